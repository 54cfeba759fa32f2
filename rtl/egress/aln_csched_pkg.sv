// Types shared by the credit scheduler blocks
package aln_csched_pkg;
  import aln_pkg::*;

  localparam int unsigned Sources = NumCards;
  localparam int unsigned RowsPerSource = NumPorts * NumClasses;
  localparam int unsigned Flows = Sources * RowsPerSource;
  localparam int unsigned SourceBits = CardIndexBits;
  localparam int unsigned RowBits = PortIndexBits + ClassBits;
  localparam int unsigned ReturnedBits = 32;

  // Grant bytes carry one bit above the 24-bit byte counts, so a grant that
  // rounds up past the largest count is still seen as too big for the pool.
  localparam int unsigned GrantBytesBits = ByteCountBits + 1;

  typedef logic [SourceBits-1:0] source_t;
  typedef logic [RowBits-1:0] row_t;
  typedef logic [GrantBytesBits-1:0] grant_bytes_t;

  // A flow is {source card, own port, class}, the same layout as a VOQ index
  typedef struct packed {
    source_t source;
    row_t    row;
  } flow_t;

  // Flow state split by writer. The entry path owns the stamp and demand
  // parts, the grant path owns the issued part.
  typedef struct packed {
    logic [ReturnedBits-1:0] returned;
    aln_stamp_t              stamp;
  } stamp_entry_t;

  typedef struct packed {
    aln_quanta_t received;
    aln_bytes_t  need;
    aln_level_e  level;
  } demand_entry_t;

  // The audit mark says the flow was behind at the last audit visit
  typedef struct packed {
    logic        audit_mark;
    aln_quanta_t issued;
  } issued_entry_t;

  typedef struct packed {
    logic          valid;
    flow_t flow;
    demand_entry_t data;
  } demand_write_t;

  typedef struct packed {
    logic          valid;
    flow_t flow;
    issued_entry_t data;
  } issued_write_t;

  typedef enum logic [2:0] {
    OpEntry    = 3'd0,
    OpOpen     = 3'd1,
    OpLost     = 3'd2,
    OpSync     = 3'd3,
    OpAnnounce = 3'd4
  } op_kind_e;

  // One operation on the entry path. Entry fields are used by OpEntry,
  // session and answer by the session operations.
  typedef struct packed {
    op_kind_e                kind;
    flow_t flow;
    aln_session_t            session;
    logic                    answer;
    aln_level_e              level;
    aln_bytes_t              need;
    aln_stamp_t              stamp;
    aln_quanta_t             received;
    logic [ReturnedBits-1:0] returned;
  } op_t;

  // Session step as the grant path and the other blocks see it
  typedef struct packed {
    logic         valid;
    op_kind_e     kind;
    source_t      source;
    aln_session_t session;
    logic         answer;
  } session_step_t;

  // Eligibility bit for the selection block
  typedef struct packed {
    logic valid;
    flow_t flow;
    logic eligible;
  } bit_update_t;

  typedef struct packed {
    logic    valid;
    source_t source;
  } source_event_t;

  typedef struct packed {
    logic         valid;
    flow_t flow;
    grant_bytes_t bytes;
  } grant_t;

  typedef struct packed {
    logic              valid;
    source_t           source;
    aln_credit_entry_t entry;
  } credit_push_t;

  typedef enum logic [1:0] {
    PackOpen     = 2'd0,
    PackLost     = 2'd1,
    PackAnnounce = 2'd2,
    PackSync     = 2'd3
  } pack_kind_e;

  typedef struct packed {
    logic         valid;
    pack_kind_e   kind;
    source_t      source;
    aln_session_t session;
    logic         answer;
  } pack_control_t;

endpackage
