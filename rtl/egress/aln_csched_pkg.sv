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

  // Entry lanes. Every flow belongs to one lane, chosen by the low bits of
  // its source, port and class together, so that neither one source nor one
  // port and class load a single lane. Each lane has its own bank of every
  // table the entry path writes.
  localparam int unsigned EntryLanes = (Sources < 4) ? Sources : 4;
  localparam int unsigned EntryLaneShift = $clog2(EntryLanes);
  localparam int unsigned EntryLaneBits = (EntryLanes > 1) ? EntryLaneShift : 1;
  localparam int unsigned LaneFlows = Flows / EntryLanes;
  localparam int unsigned BankAddressBits = (LaneFlows > 1) ? $clog2(LaneFlows) : 1;

  typedef logic [SourceBits-1:0] source_t;
  typedef logic [RowBits-1:0] row_t;
  typedef logic [GrantBytesBits-1:0] grant_bytes_t;
  typedef logic [EntryLaneBits-1:0] lane_t;
  typedef logic [BankAddressBits-1:0] bank_address_t;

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

  function automatic lane_t lane_of(flow_t flow);
    lane_t lane;
    lane = lane_t'(flow.source) ^ lane_t'(flow.row) ^ lane_t'(flow.row >> ClassBits);
    return lane & lane_t'(EntryLanes - 1);
  endfunction

  // A flow's word in its lane's bank. The source's low bits follow from the
  // lane, the port and the class, so they are left out.
  function automatic bank_address_t bank_address(flow_t flow);
    return bank_address_t'({32'(flow.source) >> EntryLaneShift, flow.row});
  endfunction

  // Only the port and class of an entry name its flow
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic flow_t flow_of(source_t source, aln_voq_state_entry_t entry);
    flow_t flow;
    flow.source = source;
    flow.row = row_t'({entry.port[PortIndexBits-1:0], entry.tclass});
    return flow;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Error detail words
  function automatic aln_credit_detail_t flow_detail(flow_t flow, aln_session_t session);
    aln_credit_detail_t detail;
    detail = '0;
    detail.card = aln_card_t'(flow.source);
    detail.session = session;
    detail.voq.card = aln_card_t'(flow.source);
    detail.voq.port = aln_port_t'(flow.row[RowBits-1:ClassBits]);
    detail.voq.tclass = flow.row[ClassBits-1:0];
    return detail;
  endfunction

  function automatic aln_credit_detail_t cell_detail(aln_card_t card, aln_session_t session);
    aln_credit_detail_t detail;
    detail = '0;
    detail.card = card;
    detail.session = session;
    return detail;
  endfunction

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

  // Pool claim that the room covers, for the selection to offer
  typedef struct packed {
    logic valid;
    flow_t flow;
  } claim_t;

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
