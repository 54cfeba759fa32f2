// Reorder unit internals
package aln_rob_pkg;
  import aln_pkg::*;

  // Context banks
  // Contexts are spread over eight banks by class ^ card[2:0], so the classes
  // of one card, and one class of eight neighbouring cards, land apart. A bank
  // takes one insert or one other operation a cycle, which is about one busy
  // context's worth at 241-byte packets.
  localparam int unsigned RowBanks = 8;
  localparam int unsigned RowBankBits = 3;
  localparam int unsigned BankContexts = NumContexts / RowBanks;
  localparam int unsigned EntryBits = CtxIndexBits - RowBankBits;

  // Window rows
  localparam int unsigned WindowSlots = RobWindow;
  localparam int unsigned SlotBits = $clog2(WindowSlots);
  localparam int unsigned SlotPairs = WindowSlots / 2;
  localparam int unsigned PointerDepth = BankContexts * SlotPairs;
  localparam int unsigned SpanBits = SlotBits + 1;
  localparam int unsigned VersionBits = 6;

  // A source's generation counts its session opens and closes. It only has to
  // outlast one pass of the buffer sweep.
  localparam int unsigned GenerationBits = 8;

  // Cell buffer
  localparam int unsigned BankCells = BufCells / BufBanks;
  localparam int unsigned BankCellBits = $clog2(BankCells);
  localparam int unsigned BufBankBits = $clog2(BufBanks);
  localparam int unsigned BufPointerBits = BufBankBits + BankCellBits;
  localparam int unsigned HalfBanks = BufBanks / 2;
  localparam int unsigned EccCellBits = CellWords * EccWordBits;
  localparam int unsigned FreeCountBits = $clog2(BufCells + 1);

  // Timer stamps count cycles and wrap well above the largest timeout
  localparam int unsigned TimerBits = 25;

  typedef logic [RowBankBits-1:0] rob_bank_t;
  typedef logic [EntryBits-1:0] rob_entry_t;
  typedef logic [SlotBits-1:0] rob_slot_t;
  typedef logic [WindowSlots-1:0] rob_row_t;
  typedef logic [SpanBits-1:0] rob_span_t;
  typedef logic [VersionBits-1:0] rob_version_t;
  typedef logic [GenerationBits-1:0] rob_generation_t;
  typedef logic [BufPointerBits-1:0] rob_pointer_t;
  typedef logic [BufBankBits-1:0] rob_buf_bank_t;
  typedef logic [EccCellBits-1:0] rob_ecc_cell_t;
  typedef logic [TimerBits-1:0] rob_time_t;

  // Waits of contexts, for the release order. A packet is held once its
  // context has waited HeldAge cycles.
  localparam int unsigned WaitBits = 14;
  localparam int unsigned HeldAge = 640;
  typedef logic [WaitBits-1:0] rob_wait_t;

  // State of one context as kept in its bank
  typedef struct packed {
    rob_generation_t generation;
    logic            discard;
    rob_version_t    version;
    aln_ctx_seq_t    receive_point;
    rob_row_t        sop;
    rob_row_t        eop;
    rob_row_t        present;
  } rob_ctx_state_t;

  typedef enum logic [2:0] {
    OpNone    = 3'd0,
    OpInsert  = 3'd1,
    OpRelease = 3'd2,
    OpProbe   = 3'd3,
    OpTimeout = 3'd4,
    OpSkip    = 3'd5
  } rob_op_e;

  // Operation from the dispatcher. Release, timeout and skip clear the slots
  // from one receive point up to the next and move E there. A release names
  // the generation it was made in, a timeout or skip the version of the word.
  // The flag is the discard flag that a timeout or skip leaves behind. An
  // expired timeout or skip waited too long to trust its version and changes
  // nothing.
  typedef struct packed {
    logic               valid;
    rob_op_e            kind;
    rob_bank_t          bank;
    rob_entry_t         entry;
    aln_ctx_seq_t from;
    aln_ctx_seq_t       to;
    rob_version_t       version;
    rob_generation_t    generation;
    logic               flag;
    logic               expired;
  } rob_op_t;

  // Data cell on a merge lane
  typedef struct packed {
    logic      valid;
    rob_bank_t bank;
    aln_cell_t data;
  } rob_lane_t;

  // Insert as the bank sees it
  typedef struct packed {
    logic         valid;
    logic         lane;
    logic         session_ok;
    rob_entry_t   entry;
    aln_ctx_seq_t seq;
    logic         sop;
    logic         eop;
  } rob_insert_t;

  // Whole packet at E
  typedef struct packed {
    rob_entry_t      entry;
    aln_ctx_seq_t    receive_point;
    rob_span_t       cells;
    rob_generation_t generation;
  } rob_ready_t;

  // Cells to free after a timeout or a skip, and the move of E it made
  typedef struct packed {
    rob_bank_t          bank;
    rob_entry_t         entry;
    rob_row_t           slots;
    rob_generation_t    generation;
    logic               moved;
    aln_ctx_seq_t from;
    aln_ctx_seq_t       to;
  } rob_drop_t;

  // One move of E as it reaches the pool, for the seen counts
  typedef struct packed {
    logic                     valid;
    aln_ctx_index_t           ctx;
    rob_generation_t          generation;
    aln_ctx_seq_t from;
    aln_ctx_seq_t             to;
    rob_span_t                cells;
    logic [ByteCountBits-1:0] bytes;
  } rob_job_t;

  // Owner requests toward the dispatcher
  typedef struct packed {
    rob_op_e            kind;
    rob_entry_t         entry;
    aln_ctx_seq_t from;
    aln_ctx_seq_t       to;
    rob_version_t       version;
    logic               flag;
  } rob_owner_op_t;

  typedef struct packed {
    rob_bank_t          bank;
    rob_entry_t         entry;
    aln_ctx_seq_t from;
    aln_ctx_seq_t       to;
    rob_generation_t    generation;
  } rob_release_update_t;

  // Owner tag of a buffer cell
  typedef struct packed {
    aln_ctx_index_t  ctx;
    rob_generation_t generation;
  } rob_tag_t;

  // The bank hash reads only the low card and class bits
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic rob_bank_t bank_of(aln_ctx_index_t ctx);
    return ctx[RowBankBits-1:0] ^ rob_bank_t'(ctx >> ClassBits);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic rob_entry_t entry_of(aln_ctx_index_t ctx);
    return rob_entry_t'(ctx >> RowBankBits);
  endfunction

  function automatic aln_ctx_index_t ctx_of(rob_bank_t bank, rob_entry_t entry);
    aln_ctx_index_t ctx;
    ctx = aln_ctx_index_t'({entry, RowBankBits'(0)});
    ctx[RowBankBits-1:0] = bank ^ rob_bank_t'(ctx >> ClassBits);
    return ctx;
  endfunction

  // The card does not depend on the bank, because the bank hash only mixes
  // the low card bits into the low class bits.
  function automatic logic [CardIndexBits-1:0] card_of(rob_entry_t entry);
    return CardIndexBits'(entry >> (ClassBits - RowBankBits));
  endfunction

endpackage
