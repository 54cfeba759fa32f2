// Alnaslink-CF shared definitions
package aln_pkg;

  // Configuration

  typedef struct packed {
    int unsigned num_cards;
    int unsigned num_ports;
    int unsigned num_classes;
    int unsigned num_links;
    int unsigned ring_slots;
    int unsigned buf_cells;
    int unsigned buf_banks;
    int unsigned rob_window;
    int unsigned min_packet_bytes;
    int unsigned max_packet_bytes;
    int unsigned spray_lanes;
    int unsigned rx_held_cells;
    int unsigned rx_fifo_words;
    int unsigned rx_xoff_words;
    int unsigned rx_xon_words;
    int unsigned rx_xoff_repeat;
  } aln_cfg_t;

  localparam aln_cfg_t AlnCfgFull = '{
      num_cards: 64,
      num_ports: 16,
      num_classes: 8,
      num_links: 24,
      ring_slots: 64,
      buf_cells: 4096,
      buf_banks: 16,
      rob_window: 256,
      min_packet_bytes: 64,
      max_packet_bytes: 9216,
      spray_lanes: 3,
      rx_held_cells: 4,
      rx_fifo_words: 256,
      rx_xoff_words: 32,
      rx_xon_words: 16,
      rx_xoff_repeat: 24
  };

  // Only the table sizes shrink for place and route. Header fields keep
  // their full widths, so the wire format is the same in both builds.
  localparam aln_cfg_t AlnCfgReduced = '{
      num_cards: 4,
      num_ports: 2,
      num_classes: 8,
      num_links: 4,
      ring_slots: 64,
      buf_cells: 512,
      buf_banks: 4,
      rob_window: 256,
      min_packet_bytes: 64,
      max_packet_bytes: 9216,
      spray_lanes: 3,
      rx_held_cells: 4,
      rx_fifo_words: 256,
      rx_xoff_words: 32,
      rx_xon_words: 16,
      rx_xoff_repeat: 24
  };

  // Proofs only. Two cards, two links and a window of eight sequences keep
  // the reorder and merge state small enough for the model checker. The merge
  // proof also runs with more links.
`ifdef ALN_FORMAL_LINKS
  localparam int unsigned FormalLinks = `ALN_FORMAL_LINKS;
`else
  localparam int unsigned FormalLinks = 2;
`endif

  localparam aln_cfg_t AlnCfgFormal = '{
      num_cards: 2,
      num_ports: 2,
      num_classes: 8,
      num_links: FormalLinks,
      ring_slots: 8,
      buf_cells: 64,
      buf_banks: 4,
      rob_window: 8,
      min_packet_bytes: 64,
      max_packet_bytes: 9216,
      spray_lanes: 3,
      rx_held_cells: 4,
      rx_fifo_words: 32,
      rx_xoff_words: 16,
      rx_xon_words: 8,
      rx_xoff_repeat: 24
  };

`ifdef ALN_FORMAL
  localparam aln_cfg_t AlnCfg = AlnCfgFormal;
`elsif ALN_REDUCED
  localparam aln_cfg_t AlnCfg = AlnCfgReduced;
`else
  localparam aln_cfg_t AlnCfg = AlnCfgFull;
`endif

  // Derived sizes of the selected build
  localparam int unsigned NumCards = AlnCfg.num_cards;
  localparam int unsigned NumPorts = AlnCfg.num_ports;
  localparam int unsigned NumClasses = AlnCfg.num_classes;
  localparam int unsigned NumLinks = AlnCfg.num_links;
  localparam int unsigned NumVoqs = NumCards * NumPorts * NumClasses;
  localparam int unsigned NumContexts = NumCards * NumClasses;
  localparam int unsigned NumFlows = NumCards * NumPorts * NumClasses;
  localparam int unsigned RingSlots = AlnCfg.ring_slots;
  localparam int unsigned RingCountBits = $clog2(RingSlots + 1);
  localparam int unsigned BufCells = AlnCfg.buf_cells;
  localparam int unsigned BufBanks = AlnCfg.buf_banks;
  localparam int unsigned RobWindow = AlnCfg.rob_window;
  localparam int unsigned SprayLanes = AlnCfg.spray_lanes;

  // Wire format constants
  localparam int unsigned WordBits = 128;
  localparam int unsigned WordBytes = WordBits / 8;
  localparam int unsigned CellWords = 16;
  localparam int unsigned CellBits = CellWords * WordBits;
  localparam int unsigned CellBytes = CellWords * WordBytes;
  localparam int unsigned HeaderBytes = 12;
  localparam int unsigned CrcBytes = 4;
  localparam int unsigned MinCellWords = 4;
  localparam int unsigned MaxPayloadBytes = CellBytes - HeaderBytes - CrcBytes;
  localparam int unsigned EccBits = 9;
  localparam int unsigned EccWordBits = WordBits + EccBits;
  localparam int unsigned BeatBits = 2048;
  localparam int unsigned BeatBytes = BeatBits / 8;

  // Field widths (fixed by the wire format, the same in every build)
  localparam int unsigned CardBits = 6;
  localparam int unsigned PortBits = 4;
  localparam int unsigned ClassBits = 3;
  localparam int unsigned LinkIdBits = 5;
  localparam int unsigned LinkSeqBits = 12;
  localparam int unsigned CtxSeqBits = 14;
  localparam int unsigned SessionBits = 4;
  localparam int unsigned VoqBits = CardBits + PortBits + ClassBits;
  localparam int unsigned CtxBits = CardBits + ClassBits;
  localparam int unsigned ByteCountBits = 24;
  localparam int unsigned PacketLenBits = 14;
  localparam int unsigned QuantaBits = 24;
  localparam int unsigned StampBits = 16;
  localparam int unsigned LenWordsBits = 5;

  typedef logic [CardBits-1:0] aln_card_t;
  typedef logic [PortBits-1:0] aln_port_t;
  typedef logic [ClassBits-1:0] aln_class_t;
  typedef logic [LinkSeqBits-1:0] aln_link_seq_t;
  typedef logic [CtxSeqBits-1:0] aln_ctx_seq_t;
  typedef logic [SessionBits-1:0] aln_session_t;
  typedef logic [ByteCountBits-1:0] aln_bytes_t;
  typedef logic [PacketLenBits-1:0] aln_pkt_len_t;
  typedef logic [QuantaBits-1:0] aln_quanta_t;
  typedef logic [StampBits-1:0] aln_stamp_t;
  typedef logic [NumLinks-1:0] aln_link_mask_t;
  typedef logic [NumCards-1:0] aln_card_mask_t;

  // VOQ and flow numbers are {card, port, class}, contexts are {card, class}
  typedef struct packed {
    aln_card_t  card;
    aln_port_t  port;
    aln_class_t tclass;
  } aln_voq_id_t;

  typedef struct packed {
    aln_card_t  card;
    aln_class_t tclass;
  } aln_ctx_id_t;

  typedef logic [WordBits-1:0] aln_word_t;
  typedef logic [EccWordBits-1:0] aln_ecc_word_t;
  typedef logic [CellWords-1:0][WordBits-1:0] aln_cell_t;

  // Unit types, the first byte of every cell and control word

  typedef enum logic [7:0] {
    UnitIdle     = 8'h00,
    UnitData     = 8'h11,
    UnitCredit   = 8'h12,
    UnitVoqState = 8'h13,
    UnitReach    = 8'h14,
    UnitNull     = 8'h15,
    UnitAck      = 8'h21,
    UnitNak      = 8'h22,
    UnitAlign    = 8'h23,
    UnitFlow     = 8'h24,
    UnitLinkMgmt = 8'h25
  } aln_unit_e;

  localparam logic [3:0] UnitClassCell = 4'h1;
  localparam logic [3:0] UnitClassControl = 4'h2;

  // Cell header, bytes 0 to 11 of word 0. Fields are listed from byte 11
  // down to byte 0, so the struct overlays word bits [95:0] directly.
  typedef struct packed {
    logic [15:0]             reserved_b10;
    logic [7:0]              payload_bytes;
    logic [1:0]              reserved_b8;
    aln_ctx_seq_t            ctx_seq;
    logic                    reserved_b6;
    aln_class_t              tclass;
    aln_port_t               dst_port;
    logic [1:0]              reserved_b5;
    aln_card_t               dst_card;
    logic                    eop;
    logic                    sop;
    aln_card_t               src_card;
    aln_session_t            session;
    aln_link_seq_t           link_seq;
    logic [2:0]              reserved_b1;
    logic [LenWordsBits-1:0] len_words;
    aln_unit_e               unit;
  } aln_cell_hdr_t;

  localparam int unsigned HeaderBits = $bits(aln_cell_hdr_t);

  // Control words. Bytes 1 to 13 carry the body, bytes 14 and 15 the
  // CRC-16 over bytes 0 to 13 (low byte first).
  localparam int unsigned CtrlBodyBits = 104;
  localparam int unsigned Crc16Bytes = 14;

  typedef struct packed {
    logic [15:0]             crc16;
    logic [CtrlBodyBits-1:0] body;
    aln_unit_e               unit;
  } aln_ctrl_word_t;

  // Ack and Nak body, overrun only set in a Nak
  typedef struct packed {
    logic [CtrlBodyBits-LinkSeqBits-5:0] reserved;
    logic [2:0]                          reserved_hi;
    logic                                overrun;
    aln_link_seq_t                       seq;
  } aln_acknak_body_t;

  // Flow-control body
  typedef struct packed {
    logic [CtrlBodyBits-2:0] reserved;
    logic                    xoff;
  } aln_flow_body_t;

  typedef enum logic [1:0] {
    LmTrain    = 2'd0,
    LmTrainAck = 2'd1,
    LmConfirm  = 2'd2,
    LmStatus   = 2'd3
  } aln_lm_step_e;

  // Link-management body
  typedef struct packed {
    logic [CtrlBodyBits-57:0] reserved;
    logic [7:0]               echo;
    logic [7:0]               id;
    logic [3:0]               reserved_b5;
    aln_link_seq_t            next_rcv_seq;
    logic [2:0]               reserved_b3;
    logic [LinkIdBits-1:0]    link_id;
    logic [1:0]               reserved_b2;
    aln_card_t                card;
    logic [4:0]               reserved_b1;
    logic                     fresh;
    aln_lm_step_e             step;
  } aln_lm_body_t;

  // The alignment word is byte 0 = UnitAlign and bytes 1 to 15 = AlignFill.
  localparam logic [7:0] AlignFill = 8'hA5;
  localparam aln_word_t AlignWord = {{15{AlignFill}}, UnitAlign};
  localparam aln_word_t IdleWord = '0;

  // Credit cell payload. Payload bytes 0 to 3 are in word 0 after the
  // header, so the window row is word 1 and credit entries start at word 2.
  localparam int unsigned CreditEntryBits = 32;
  localparam int unsigned CreditEntriesPerCell = 52;

  typedef struct packed {
    logic [15:0] reserved;
    logic [7:0]  num_entries;
    logic [5:0]  reserved_flags;
    logic        resend;
    logic        session_answer;
  } aln_ctrl_cell_flags_t;

  typedef struct packed {
    logic         valid;
    logic         reserved;
    aln_ctx_seq_t receive_point;
  } aln_window_entry_t;

  typedef struct packed {
    logic        reserved;
    aln_port_t   port;
    aln_class_t  tclass;
    aln_quanta_t granted;
  } aln_credit_entry_t;

  // VOQ-state cell payload. Word 0 payload bytes carry the flags, entries
  // are words 1 to 14, one entry per word.
  localparam int unsigned VoqStateEntriesPerCell = 14;

  typedef enum logic [1:0] {
    LevelEmpty = 2'd0,
    LevelLow   = 2'd1,
    LevelHigh  = 2'd2
  } aln_level_e;

  typedef struct packed {
    logic [31:0] returned_bytes;
    logic [7:0]  reserved_b11;
    aln_quanta_t received;
    logic [7:0]  reserved_b7;
    aln_bytes_t  need;
    aln_stamp_t  stamp;
    logic [5:0]  reserved_b1;
    aln_level_e  level;
    logic        reserved_b0;
    aln_class_t  tclass;
    aln_port_t   port;
  } aln_voq_state_entry_t;

  typedef struct packed {
    logic [15:0] reserved;
    logic [7:0]  num_entries;
    logic [6:0]  reserved_flags;
    logic        fresh;
  } aln_voq_state_flags_t;

  // Context report of a VOQ-state cell, in word L-1 bits [95:0]. The bytes
  // are the payload bytes segmented into context (dst_card, tclass) in the
  // cell's session before sequence ctx_seq, which starts a packet.
  typedef struct packed {
    logic [31:0]  reserved_hi;
    logic         valid;
    logic [11:0]  reserved_mid;
    aln_class_t   tclass;
    logic [1:0]   reserved_lo;
    aln_ctx_seq_t ctx_seq;
    logic [31:0]  bytes;
  } aln_context_report_t;

  // Reachability cell payload. Word 1 bits [63:0] carry the card mask of the
  // fabric element named by the header's source card field.
  typedef logic [63:0] aln_reach_mask_t;

  // Internal cell moves. The whole cell travels in one cycle.

  typedef struct packed {
    logic      valid;
    aln_cell_t data;
  } aln_cell_req_t;

  // One spray lane into the rings: the selected link takes the cell.
  typedef struct packed {
    logic           valid;
    aln_link_mask_t link_select;
    aln_cell_t      data;
  } aln_ring_write_t;

  // Cells toward reassembly, two lanes a cycle, always from one packet
  typedef struct packed {
    logic      valid;
    logic      ecc_error;
    aln_cell_t data;
  } aln_release_cell_t;

  // TM interface

  typedef struct packed {
    aln_voq_id_t  voq;
    aln_bytes_t   depth;
    aln_pkt_len_t head_length;
    logic         done;
    aln_bytes_t   done_bytes;
    logic [15:0]  done_packets;
  } aln_depth_report_t;

  typedef struct packed {
    aln_voq_id_t voq;
    aln_bytes_t  allowance;
  } aln_dequeue_cmd_t;

  typedef struct packed {aln_voq_id_t voq;} aln_ingress_user_t;

  typedef struct packed {
    logic       error;
    aln_class_t tclass;
    aln_port_t  port;
    aln_card_t  src_card;
  } aln_egress_user_t;

  // Segmenter to VOQ unit: one report per packet
  typedef struct packed {
    aln_voq_id_t  voq;
    aln_pkt_len_t bytes;
    logic [5:0]   cells;
    aln_session_t session;
    logic         discarded;
  } aln_seg_report_t;

  // VOQ unit to segmenter: restart the contexts toward one card
  typedef struct packed {
    aln_card_t    card;
    aln_session_t session;
  } aln_seg_restart_t;

  // Link layer, per link

  typedef enum logic [2:0] {
    LinkDown      = 3'd0,
    LinkAlign     = 3'd1,
    LinkHandshake = 3'd2,
    LinkUp        = 3'd3,
    LinkRetrain   = 3'd4,
    LinkFailed    = 3'd5
  } aln_link_state_e;

  // What the transmitter may send in each link state
  typedef enum logic [1:0] {
    TxModeIdle     = 2'd0,
    TxModeTraining = 2'd1,
    TxModeUp       = 2'd2,
    TxModeFailed   = 2'd3
  } aln_tx_mode_e;

  typedef struct packed {
    logic          valid;
    aln_link_seq_t seq;
  } aln_seq_msg_t;

  // Receiver to its own transmitter: what the peer told us, and what we
  // must tell the peer. Pending requests stay asserted until *_sent.
  typedef struct packed {
    aln_seq_msg_t  peer_ack;
    aln_seq_msg_t  peer_nak;
    logic          peer_nak_overrun;
    logic          peer_xoff;
    logic          ack_pending;
    logic          nak_pending;
    logic          nak_overrun;
    aln_link_seq_t ack_nak_seq;
    logic          flow_pending;
    logic          flow_xoff;
  } aln_rx_to_tx_t;

  typedef struct packed {
    logic ack_sent;
    logic nak_sent;
    logic flow_sent;
  } aln_tx_to_rx_t;

  // Link manager to transmitter
  typedef struct packed {
    aln_tx_mode_e  mode;
    logic          lm_pending;
    aln_word_t     lm_word;
    logic          reset_sequence;
    logic          replay_request;
    // A copy is under way: no cell starts and no spray write arrives
    logic          copy_hold;
    logic          copy_done;
    logic          rescue_read;
    aln_link_seq_t rescue_seq;
  } aln_lmgr_to_tx_t;

  // Transmitter to link manager
  typedef struct packed {
    logic               lm_sent;
    logic               retrain_request;
    logic               fail_request;
    logic               error_nak;
    // The oldest uncopied cell is past the hold limit
    logic               hold;
    // A cell is being read from the ring for transmit
    logic               cell_busy;
    aln_link_seq_t      acked_seq;
    aln_link_seq_t      next_transmit_seq;
    aln_link_seq_t      first_uncopied;
    logic               rescue_valid;
    logic               rescue_ecc_error;
    // Ring slot, lowest failing word and its syndrome of a rescued cell, valid
    // the cycle after rescue_valid
    logic [11:0]        rescue_ecc_slot;
    logic [3:0]         rescue_ecc_word;
    logic [EccBits-1:0] rescue_ecc_syndrome;
    aln_cell_t          rescue_cell;
  } aln_tx_to_lmgr_t;

  // Receiver to link manager
  typedef struct packed {
    logic          word_seen;
    logic          align_seen;
    logic          framing_error;
    logic          bad_word;
    logic          lm_valid;
    aln_word_t     lm_word;
    aln_link_seq_t next_rcv_seq;
  } aln_rx_to_lmgr_t;

  // Link manager to receiver
  typedef struct packed {
    logic reset_sequence;
    logic enable;
  } aln_lmgr_to_rx_t;

  // Transmitter status seen by the spray
  typedef struct packed {
    logic                     full;
    logic                     xoff;
    logic [15:0]              queued_bytes;
    logic [RingCountBits-1:0] held_cells;
  } aln_tx_status_t;

  // Egress: received cell offered by a receiver to the merge. Second is set
  // while a second complete cell waits behind this one.
  typedef struct packed {
    logic      valid;
    logic      second;
    aln_cell_t data;
  } aln_rx_cell_t;

  // Reachability cell with the link it came in on
  typedef struct packed {
    logic                  valid;
    logic [LinkIdBits-1:0] link;
    aln_cell_t             data;
  } aln_reach_cell_t;

  // Reorder unit to credit scheduler
  typedef struct packed {
    logic         valid;
    aln_ctx_id_t  ctx;
    aln_ctx_seq_t receive_point;
  } aln_rob_window_t;

  typedef struct packed {
    logic       valid;
    aln_card_t  src_card;
    aln_bytes_t bytes;
  } aln_pool_release_t;

  // Generation of a source in the credit scheduler's audit
  localparam int unsigned AuditTagBits = 2;

  // Credit scheduler to reorder unit: ask for the seen count of a context
  typedef struct packed {
    logic                    valid;
    aln_ctx_id_t             ctx;
    aln_ctx_seq_t            receive_point;
    logic [AuditTagBits-1:0] tag;
  } aln_seen_query_t;

  // Reorder unit to credit scheduler: the pool bytes reorder has released
  // for a context in this session, sent for every move of E that reaches the
  // pool and every query. Quiet means no accepted cell of the context is
  // still waiting for its release to the pool, and settled that every move
  // of E up to receive_point has reached it. An answer to a query returns
  // its tag, and the answer to a move has none.
  typedef struct packed {
    logic                     valid;
    logic                     answer;
    aln_ctx_id_t              ctx;
    aln_ctx_seq_t             receive_point;
    logic [AuditTagBits-1:0]  tag;
    logic                     quiet;
    logic                     settled;
    logic [ByteCountBits-1:0] seen_bytes;
  } aln_rob_seen_t;

  // Credit scheduler to reorder unit: start a new session with one source
  typedef struct packed {
    logic         valid;
    aln_card_t    src_card;
    aln_session_t session;
  } aln_session_open_t;

  // Event pulses toward the counters, one bit per counted event

  // Reason a received cell is malformed, one bit set
  typedef struct packed {
    logic unknown_type;
    logic destination;
    logic length;
  } aln_malformed_t;

  // Fields are only ever added at the top, so the bit position of an
  // existing event stays put for the testbenches.
  typedef struct packed {
    logic hold_expired;
    logic word_sent;
    logic nak_received_overrun;
    logic ack_out_of_range;
    logic nak_received;
    logic replay_started;
    logic replay_rollover;
    logic ecc_corrected;
    logic ecc_uncorrectable;
    logic cell_sent;
  } aln_ltx_events_t;

  typedef struct packed {
    logic malformed_type;
    logic malformed_destination;
    logic malformed_length;
    logic nak_sent;
    logic nak_sent_overrun;
    logic word_received;
    logic cell_received;
    logic crc32_error;
    logic crc16_error;
    logic framing_error;
    logic sequence_gap;
    logic duplicate;
    logic overrun;
    logic malformed;
    logic null_cell;
  } aln_lrx_events_t;

  typedef struct packed {
    logic damp_released;
    logic damp_suppressed;
    logic retrain_peer;
    logic retrain_error_rate;
    logic retrain_rollover;
    logic link_up;
    logic link_failed;
    logic retrain;
    logic alignment_lost;
    logic rescued_cell;
    logic rescue_ecc_drop;
  } aln_lmgr_events_t;

  typedef struct packed {
    logic unreachable_drop;
    logic turned_back;
  } aln_spray_events_t;

  typedef struct packed {
    logic       dequeue_command;
    logic       credit_entry;
    aln_bytes_t credit_bytes;
    logic       credit_returned;
    aln_bytes_t returned_bytes;
    logic       tm_count_mismatch;
    logic       tm_no_command;
    logic       credit_stale;
    logic       session_adopted;
    logic       session_refused;
  } aln_voq_events_t;

  typedef struct packed {
    logic packet_segmented;
    logic packet_discarded;
  } aln_seg_events_t;

  typedef struct packed {
    logic malformed;
    logic error_end;
    logic ecc_drop;
    logic packet_out;
  } aln_reasm_events_t;

  typedef struct packed {
    logic session_opened;
    logic stale_state;
    logic wrong_session;
    logic pool_full;
    logic source_lost;
    logic credit_issued;
    logic credit_returned;
    logic audit_repaired;
    logic state_dropped;
  } aln_csched_events_t;

  // Detail words of captured errors. Each is 32 bits, first field on top.

  // Unit type, our reference sequence and the sequence the unit carried
  typedef struct packed {
    logic [7:0]    unit;
    aln_link_seq_t local_seq;
    aln_link_seq_t carried;
  } aln_seq_detail_t;

  // Header of a malformed cell. A cell type always has 0x1 on top.
  typedef struct packed {
    aln_card_t               src_card;
    aln_card_t               dst_card;
    logic [7:0]              payload_bytes;
    logic [3:0]              unit_low;
    logic [2:0]              reserved;
    logic [LenWordsBits-1:0] len_words;
  } aln_hdr_detail_t;

  // Ring slot or reorder buffer cell, lowest failing word, its syndrome
  typedef struct packed {
    logic [3:0]         reserved_hi;
    logic [11:0]        address;
    logic [3:0]         word;
    logic [2:0]         reserved;
    logic [EccBits-1:0] syndrome;
  } aln_ecc_detail_t;

  typedef enum logic [3:0] {
    FailNone             = 4'd0,
    FailAlignment        = 4'd1,
    FailHandshakeTimeout = 4'd2,
    FailRetrainTimeout   = 4'd3,
    FailInconsistent     = 4'd4,
    FailTrainingInUp     = 4'd5,
    FailHoldExpired      = 4'd6,
    FailDisabled         = 4'd7,
    FailErrorRate        = 4'd8
  } aln_fail_cause_e;

  typedef struct packed {
    logic [15:0]     penalty;
    logic [7:0]      reserved;
    logic [3:0]      state;
    aln_fail_cause_e cause;
  } aln_fail_detail_t;

  typedef struct packed {
    logic [3:0]    reserved_hi;
    aln_link_seq_t next_transmit_seq;
    logic [3:0]    reserved;
    aln_link_seq_t acked_seq;
  } aln_retrain_detail_t;

  typedef struct packed {
    logic [15:0] reserved;
    logic [15:0] penalty;
  } aln_damp_detail_t;

  // Cell at reassembly
  typedef struct packed {
    logic [1:0]   reserved_hi;
    aln_card_t    src_card;
    logic [4:0]   reserved;
    aln_class_t   tclass;
    logic         eop;
    logic         sop;
    aln_ctx_seq_t ctx_seq;
  } aln_cell_detail_t;

  typedef struct packed {
    logic [18:0]           reserved_hi;
    logic [LinkIdBits-1:0] link;
    logic [1:0]            reserved;
    aln_card_t             dst_card;
  } aln_spray_detail_t;

  typedef struct packed {
    logic [18:0] reserved;
    aln_voq_id_t voq;
  } aln_tm_detail_t;

  // Peer card, session carried, and the VOQ or flow the event names
  typedef struct packed {
    logic [2:0]   reserved_hi;
    aln_voq_id_t  voq;
    logic [3:0]   reserved;
    aln_session_t session;
    logic [1:0]   reserved_lo;
    aln_card_t    card;
  } aln_credit_detail_t;

  typedef struct packed {
    aln_ctx_seq_t receive_point;
    aln_session_t session;
    aln_ctx_seq_t ctx_seq;
  } aln_drop_detail_t;

  typedef struct packed {
    logic [1:0]   reserved_hi;
    aln_ctx_seq_t new_point;
    logic [1:0]   reserved;
    aln_ctx_seq_t old_point;
  } aln_timeout_detail_t;

  typedef struct packed {
    logic [9:0]            reserved_hi;
    aln_card_t             src_card;
    logic [2:0]            reserved;
    logic [LinkIdBits-1:0] link;
    logic [7:0]            unit;
  } aln_control_detail_t;

  // Per-unit detail ports, each word valid in the cycle of its event pulses
  typedef struct packed {
    aln_seq_detail_t receive;
    aln_hdr_detail_t header;
  } aln_lrx_detail_t;

  typedef struct packed {
    aln_seq_detail_t ack;
    aln_ecc_detail_t ecc;
  } aln_ltx_detail_t;

  typedef struct packed {
    logic [3:0]          align_state;
    aln_retrain_detail_t retrain;
    aln_fail_detail_t    failure;
    aln_damp_detail_t    damp;
    aln_ecc_detail_t     rescue_ecc;
  } aln_lmgr_detail_t;

  typedef struct packed {
    aln_tm_detail_t     tm;
    aln_credit_detail_t credit;
  } aln_voq_detail_t;

  typedef struct packed {aln_credit_detail_t credit;} aln_csched_detail_t;

  typedef struct packed {
    aln_drop_detail_t [1:0] lane_drop;
    aln_timeout_detail_t    timeout;
    aln_control_detail_t    control;
    aln_ecc_detail_t [1:0]  ecc;
  } aln_rob_detail_t;

  typedef struct packed {aln_cell_detail_t released;} aln_reasm_detail_t;

  // Error injection into the next data cell written to one buffer. The arm
  // bits are one-cycle pulses, the other fields hold their register values.
  typedef struct packed {
    logic                  arm_buffer;
    logic                  arm_ring;
    logic [LinkIdBits-1:0] link;
    logic                  double_bit;
    logic [3:0]            word;
    logic [7:0]            bit1;
    logic [7:0]            bit0;
  } aln_ecc_inject_t;

  // Configuration registers as the units see them

  typedef struct packed {
    aln_card_t card_id;
    logic [NumLinks-1:0] link_enable;
    logic [15:0] ack_latency;
    logic [15:0] replay_timeout;
    logic [15:0] align_interval;
    logic [15:0] align_loss_cycles;
    logic [15:0] flow_refresh;
    logic [15:0] handshake_timeout;
    logic [3:0] credit_quantum_log2;
    aln_bytes_t allowance_cap;
    aln_bytes_t need_cap;
    aln_bytes_t level_high_on;
    aln_bytes_t level_high_off;
    logic [15:0] voq_state_pack_timer;
    logic [15:0] voq_refresh_step;
    logic [15:0] credit_pack_timer;
    logic [15:0] credit_refresh;
    logic [8:0] window_cells;
    logic [23:0] pool_bytes;
    logic [23:0] reorder_timeout;
    logic [23:0] reach_age_timeout;
    logic [23:0] source_lost_timeout;
    logic [15:0] port_rate;
    logic [15:0] root_rate;
    logic [15:0] damp_penalty;
    logic [15:0] damp_suppress;
    logic [15:0] damp_reuse;
    logic [15:0] damp_decay_cycles;
    logic [15:0] damp_ceiling;
    logic [23:0] err_window;
    logic [15:0] err_threshold;
    logic [23:0] audit_interval;
    logic [NumPorts-1:0][NumClasses-1:0] class_strict;
    logic [NumPorts-1:0][NumClasses-1:0][7:0] class_weight;
    logic [NumCards-1:0][7:0] source_weight;
    aln_ecc_inject_t ecc_inject;
  } aln_regs_t;

  // Header helpers

  // The CRC and payload bytes of the first word are not part of the header
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic aln_cell_hdr_t cell_header(aln_word_t first_word);
    return aln_cell_hdr_t'(first_word[HeaderBits-1:0]);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic unit_is_cell(logic [3:0] unit_class);
    return unit_class == UnitClassCell;
  endfunction

  // Words a cell needs for a payload of the given bytes, at least four
  function automatic logic [LenWordsBits-1:0] cell_words(logic [7:0] payload_bytes);
    logic [LenWordsBits-1:0] payload_words;
    logic [LenWordsBits-1:0] words;
    payload_words = LenWordsBits'(({1'b0, payload_bytes} + 9'd15) >> 4);
    words = payload_words + LenWordsBits'(1);
    return (words < LenWordsBits'(MinCellWords)) ? LenWordsBits'(MinCellWords) : words;
  endfunction

  // Table indices of the selected build

  localparam int unsigned CardIndexBits = (NumCards > 1) ? $clog2(NumCards) : 1;
  localparam int unsigned PortIndexBits = (NumPorts > 1) ? $clog2(NumPorts) : 1;
  localparam int unsigned VoqIndexBits = CardIndexBits + PortIndexBits + ClassBits;
  localparam int unsigned CtxIndexBits = CardIndexBits + ClassBits;
  localparam int unsigned LinkIndexBits = (NumLinks > 1) ? $clog2(NumLinks) : 1;

  typedef logic [VoqIndexBits-1:0] aln_voq_index_t;
  typedef logic [CtxIndexBits-1:0] aln_ctx_index_t;

  // Link a copied cell was read from, carried with it from the link manager
  // to the spray. A rescued cell has none.
  typedef struct packed {
    logic                     valid;
    logic [LinkIndexBits-1:0] link;
  } aln_copy_tag_t;

  // Reorder unit events. Cell outcomes come per merge lane, never two for one
  // context in a cycle, and timeouts and skips share the context field.
  typedef enum logic [2:0] {
    RobCellNone         = 3'd0,
    RobCellAccepted     = 3'd1,
    RobCellDuplicate    = 3'd2,
    RobCellOutOfWindow  = 3'd3,
    RobCellWrongSession = 3'd4,
    RobCellDiscarded    = 3'd5
  } aln_rob_cell_e;

  typedef struct packed {
    aln_rob_cell_e [1:0]  lane_event;
    aln_ctx_index_t [1:0] lane_ctx;
    logic                 timeout;
    logic                 packet_lost;
    logic                 tail_discard;
    aln_ctx_index_t       timeout_ctx;
    logic                 packet_released;
    aln_ctx_index_t       released_ctx;
    logic [1:0]           ecc_corrected;
    logic [1:0]           ecc_uncorrectable;
    logic                 control_dropped;
    logic                 session_reset;
  } aln_rob_events_t;

  function automatic aln_voq_index_t voq_index(aln_voq_id_t voq);
    return {voq.card[CardIndexBits-1:0], voq.port[PortIndexBits-1:0], voq.tclass};
  endfunction

  function automatic aln_ctx_index_t ctx_index(aln_ctx_id_t ctx);
    return {ctx.card[CardIndexBits-1:0], ctx.tclass};
  endfunction

endpackage
