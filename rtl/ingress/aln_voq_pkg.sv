// Types shared inside the VOQ unit
package aln_voq_pkg;

  import aln_pkg::*;

  // Dequeue commands tracked at once
  localparam int unsigned CommandSlots = 64;
  localparam int unsigned SlotIndexBits = $clog2(CommandSlots);

  // Window counts in cells, and cells of one packet (at most 69)
  localparam int unsigned WindowBits = 10;
  localparam int unsigned PacketCellBits = 7;

  localparam int unsigned CardVoqBits = PortIndexBits + ClassBits;
  localparam int unsigned VoqsPerCardCount = NumPorts * NumClasses;

  // Session epoch of a card, counted per adoption. A row of an older epoch
  // reads as zero counts, and the lane sweeps and the refresh sweep rewrite
  // every row long before the count comes round.
  localparam int unsigned EpochBits = 4;

  // Byte counts that run over a whole session and wrap
  localparam int unsigned RunningBits = 32;

  // Stages of the decision pipeline, from the pick to the write
  localparam int unsigned TableBusyStages = 4;

  // Lanes that write the VOQ table: reports, credit, charges
  localparam int unsigned NumTableLanes = 3;

  // Decision banks, each with its own dirty bitmap, pipeline and rows. A
  // VOQ's bank is the exclusive or of the 2-bit slices of its index, so one
  // class, one port or one card alone still spreads over every bank.
  localparam int unsigned DecisionBankBits = 2;
  localparam int unsigned DecisionBanks = 2 ** DecisionBankBits;
  localparam int unsigned LocalVoqBits = VoqIndexBits - DecisionBankBits;
  localparam int unsigned VoqsPerBank = NumVoqs / DecisionBanks;
  localparam int unsigned BankRowBits = VoqsPerCardCount / DecisionBanks;

  typedef logic [WindowBits-1:0] aln_window_count_t;
  typedef logic [SlotIndexBits-1:0] aln_slot_index_t;
  typedef logic [CardIndexBits-1:0] aln_card_index_t;
  typedef logic [PacketCellBits-1:0] aln_packet_cells_t;
  typedef logic [EpochBits-1:0] aln_epoch_t;
  typedef logic [RunningBits-1:0] aln_running_t;
  typedef logic [DecisionBankBits-1:0] aln_voq_bank_t;
  typedef logic [LocalVoqBits-1:0] aln_voq_local_t;

  typedef enum logic [2:0] {
    OpReport  = 3'd0,
    OpCredit  = 3'd1,
    OpRebase  = 3'd2,
    OpRetire  = 3'd3,
    OpCharge  = 3'd4,
    OpRefresh = 3'd5,
    OpPartial = 3'd6
  } aln_voq_op_e;

  // amount is the granted count of a credit entry, the done bytes of a
  // report, or the bytes charged by a retirement, a partial charge or a stray
  // packet. Retirements and partial charges also carry the epoch their
  // command was issued under.
  typedef struct packed {
    aln_voq_op_e    kind;
    aln_voq_index_t voq;
    aln_epoch_t     epoch;
    aln_bytes_t     depth;
    aln_pkt_len_t   head_length;
    logic           done;
    logic [15:0]    done_packets;
    aln_bytes_t     amount;
  } aln_voq_op_t;

  // Table rows, one table per writer
  typedef struct packed {
    aln_bytes_t   depth;
    aln_pkt_len_t head_length;
  } aln_voq_depth_t;

  typedef struct packed {
    aln_epoch_t   epoch;
    aln_quanta_t  received;
    aln_running_t credit_bytes;
  } aln_voq_credit_t;

  // The retired bit flips at every retirement. The decision pipeline keeps
  // the value it last saw, so it can tell that a command retired since.
  // Neither bit follows the epoch, because a command outstanding at an
  // adoption still retires and must be seen to.
  typedef struct packed {
    aln_epoch_t   epoch;
    logic         retired;
    aln_running_t charged;
  } aln_voq_charge_t;

  typedef struct packed {
    aln_epoch_t   epoch;
    aln_running_t returned_bytes;
    aln_running_t written_off;
    logic         retired_seen;
    aln_level_e   level;
    aln_bytes_t   need_sent;
    aln_quanta_t  received_sent;
    aln_stamp_t   stamp;
  } aln_voq_state_t;

  // Copy of the fields the dequeue path reads
  typedef struct packed {
    aln_epoch_t   epoch;
    logic         ready;
    aln_bytes_t   balance;
    aln_pkt_len_t head_length;
  } aln_voq_issue_entry_t;

  typedef struct packed {
    aln_card_index_t      card;
    aln_epoch_t           epoch;
    aln_voq_state_entry_t entry;
  } aln_voq_state_item_t;

  typedef struct packed {
    aln_voq_index_t voq;
    logic [15:0]    packets;
    aln_bytes_t     bytes;
  } aln_voq_close_t;

  typedef struct packed {
    aln_slot_index_t   slot;
    aln_voq_index_t    voq;
    aln_epoch_t        epoch;
    aln_window_count_t cells;
  } aln_voq_reservation_t;

  // Index helpers take the whole VOQ index and keep the part they name
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic aln_card_index_t voq_card(aln_voq_index_t voq);
    return aln_card_index_t'(voq >> CardVoqBits);
  endfunction

  function automatic aln_class_t voq_class(aln_voq_index_t voq);
    return aln_class_t'(voq);
  endfunction

  function automatic aln_ctx_index_t voq_context(aln_voq_index_t voq);
    return {voq_card(voq), voq_class(voq)};
  endfunction

  function automatic aln_voq_bank_t fold_bank(logic [VoqIndexBits-1:0] bits);
    aln_voq_bank_t bank = '0;
    for (int slice = 0; slice < VoqIndexBits; slice += DecisionBankBits) begin
      bank ^= aln_voq_bank_t'(bits >> slice);
    end
    return bank;
  endfunction

  function automatic aln_voq_bank_t voq_bank(aln_voq_index_t voq);
    return fold_bank(voq);
  endfunction

  function automatic aln_voq_local_t voq_local(aln_voq_index_t voq);
    return aln_voq_local_t'(voq >> DecisionBankBits);
  endfunction

  // The low bits are what makes the fold of the whole index come out as
  // the bank
  function automatic aln_voq_index_t voq_join(aln_voq_bank_t bank, aln_voq_local_t local_voq);
    aln_voq_bank_t low;
    low = bank ^ fold_bank(VoqIndexBits'(local_voq) << DecisionBankBits);
    return {local_voq, low};
  endfunction

  function automatic aln_voq_id_t voq_id(aln_voq_index_t voq);
    aln_voq_id_t id;
    id.card   = aln_card_t'(voq_card(voq));
    id.port   = aln_port_t'(voq[ClassBits+:PortIndexBits]);
    id.tclass = voq_class(voq);
    return id;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
