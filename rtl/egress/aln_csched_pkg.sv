// Types shared by the credit scheduler blocks
package aln_csched_pkg;
  import aln_pkg::*;

  localparam int unsigned Sources = NumCards;
  localparam int unsigned RowsPerSource = NumPorts * NumClasses;
  localparam int unsigned SourceBits = CardIndexBits;
  localparam int unsigned RowBits = PortIndexBits + ClassBits;
  localparam int unsigned ReturnedBits = 32;
  localparam int unsigned WeightBits = 8;
  localparam int unsigned FinishTagBits = 32;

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

  // Flow table entry. Weight and finish tag are kept for the WFQ scheduler
  // and pass through the pipeline unchanged.
  typedef struct packed {
    logic [FinishTagBits-1:0] finish_tag;
    logic [WeightBits-1:0]    weight;
    logic [ReturnedBits-1:0]  returned;
    aln_quanta_t              received;
    aln_quanta_t              issued;
    aln_stamp_t               stamp;
    logic                     stamp_valid;
    aln_bytes_t               need;
    aln_level_e               level;
  } flow_entry_t;

  typedef enum logic [2:0] {
    OpEntry    = 3'd0,
    OpGrant    = 3'd1,
    OpClear    = 3'd2,
    OpOpen     = 3'd3,
    OpLost     = 3'd4,
    OpSync     = 3'd5,
    OpAnnounce = 3'd6
  } op_kind_e;

  // One operation on the flow pipeline. Entry fields are used by OpEntry,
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

  // Eligibility bit written by the decide stage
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
    PackAnnounce = 2'd2
  } pack_kind_e;

  typedef struct packed {
    logic         valid;
    pack_kind_e   kind;
    source_t      source;
    aln_session_t session;
    logic         answer;
  } pack_control_t;

endpackage
