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

  // Session epochs of a card. Every EpochSweep-th adoption rebases all VOQs
  // of the card, so no VOQ can still carry an epoch value when it comes round.
  localparam int unsigned EpochBits = 4;
  localparam int unsigned EpochSweep = 2 ** EpochBits - 1;

  // Stages of the table pipeline between read and write
  localparam int unsigned TableBusyStages = 4;

  typedef logic [WindowBits-1:0] aln_window_count_t;
  typedef logic [SlotIndexBits-1:0] aln_slot_index_t;
  typedef logic [CardIndexBits-1:0] aln_card_index_t;
  typedef logic [PacketCellBits-1:0] aln_packet_cells_t;
  typedef logic [EpochBits-1:0] aln_epoch_t;

  typedef enum logic [2:0] {
    OpReport  = 3'd0,
    OpCredit  = 3'd1,
    OpRebase  = 3'd2,
    OpRetire  = 3'd3,
    OpCharge  = 3'd4,
    OpRefresh = 3'd5
  } aln_voq_op_e;

  // amount is the granted count of a credit entry, the done bytes of a
  // report, or the bytes charged by a retirement or a stray packet. A
  // retirement also carries the epoch its command was issued under.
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

  typedef struct packed {
    aln_epoch_t   epoch;
    aln_bytes_t   depth;
    aln_pkt_len_t head_length;
    aln_bytes_t   balance;
    aln_quanta_t  received;
    logic [31:0]  returned_bytes;
    aln_level_e   level;
    aln_bytes_t   need_sent;
    aln_stamp_t   stamp;
  } aln_voq_entry_t;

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

  function automatic aln_voq_id_t voq_id(aln_voq_index_t voq);
    aln_voq_id_t id;
    id.card   = aln_card_t'(voq_card(voq));
    id.port   = aln_port_t'(voq[ClassBits+:PortIndexBits]);
    id.tclass = voq_class(voq);
    return id;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
