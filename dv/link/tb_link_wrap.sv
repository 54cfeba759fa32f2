// One link end for the link testbench: transmitter, receiver and link manager
module tb_link_wrap
  import aln_pkg::*;
#(
    parameter int unsigned LinkIndex = 3
) (
    input logic clk_i,
    input logic rst_ni,

    // Registers
    input logic [CardBits-1:0] card_id_i,
    input logic link_enable_i,
    input logic [15:0] ack_latency_i,
    input logic [15:0] replay_timeout_i,
    input logic [15:0] align_interval_i,
    input logic [15:0] align_loss_i,
    input logic [15:0] flow_refresh_i,
    input logic [15:0] handshake_timeout_i,
    input logic [15:0] damp_penalty_i,
    input logic [15:0] damp_suppress_i,
    input logic [15:0] damp_reuse_i,
    input logic [15:0] damp_decay_i,
    input logic [15:0] damp_ceiling_i,
    input logic [23:0] err_window_i,
    input logic [15:0] err_threshold_i,

    // Spray lanes
    input logic [SprayLanes-1:0] lane_valid_i,
    input logic [SprayLanes-1:0] lane_to_us_i,
    input aln_cell_t [SprayLanes-1:0] lane_cell_i,
    output logic full_o,
    output logic xoff_o,
    output logic [15:0] queued_bytes_o,
    output logic [RingCountBits-1:0] held_cells_o,

    // PCS
    input logic pcs_tx_strobe_i,
    output aln_word_t pcs_tx_word_o,
    input logic pcs_rx_valid_i,
    input aln_word_t pcs_rx_word_i,

    // Received cells
    output logic cell_valid_o,
    output aln_cell_t cell_data_o,
    input logic cell_pop_i,

    // Link manager
    output logic [2:0] link_state_o,
    output logic link_up_o,
    input logic spray_drained_i,
    output logic rescue_valid_o,
    input logic rescue_ready_i,
    output aln_cell_t rescue_cell_o,
    output logic rescue_copy_o,
    output logic [LinkIndexBits-1:0] rescue_copy_link_o,

    // Observation
    output aln_link_seq_t acked_seq_o,
    output aln_link_seq_t next_transmit_seq_o,
    output aln_link_seq_t next_rcv_seq_o,
    output logic [$bits(aln_ltx_events_t)-1:0] ltx_events_o,
    output logic [$bits(aln_lrx_events_t)-1:0] lrx_events_o,
    output logic [$bits(aln_lmgr_events_t)-1:0] lmgr_events_o,
    output logic [$bits(aln_ltx_detail_t)-1:0] ltx_detail_o,
    output logic [$bits(aln_lrx_detail_t)-1:0] lrx_detail_o,
    output logic [$bits(aln_lmgr_detail_t)-1:0] lmgr_detail_o
);

  // Register struct
  aln_regs_t regs;

  always_comb begin
    regs = '0;
    regs.card_id = card_id_i;
    regs.link_enable = aln_link_mask_t'(link_enable_i) << LinkIndex;
    regs.ack_latency = ack_latency_i;
    regs.replay_timeout = replay_timeout_i;
    regs.align_interval = align_interval_i;
    regs.align_loss_cycles = align_loss_i;
    regs.flow_refresh = flow_refresh_i;
    regs.handshake_timeout = handshake_timeout_i;
    regs.damp_penalty = damp_penalty_i;
    regs.damp_suppress = damp_suppress_i;
    regs.damp_reuse = damp_reuse_i;
    regs.damp_decay_cycles = damp_decay_i;
    regs.damp_ceiling = damp_ceiling_i;
    regs.err_window = err_window_i;
    regs.err_threshold = err_threshold_i;
    regs.credit_quantum_log2 = 4'd9;
    regs.allowance_cap = 24'd16384;
    regs.need_cap = 24'd16384;
    regs.level_high_on = 24'd16384;
    regs.level_high_off = 24'd8192;
    regs.voq_state_pack_timer = 16'd64;
    regs.voq_refresh_step = 16'd8;
    regs.credit_pack_timer = 16'd32;
    regs.credit_refresh = 16'd512;
    regs.window_cells = 9'd256;
    regs.pool_bytes = 24'd262144;
    regs.reorder_timeout = 24'd8192;
    regs.reach_age_timeout = 24'd16384;
    regs.source_lost_timeout = 24'd65536;
    regs.port_rate = 16'd7529;
    regs.root_rate = 16'd60235;
  end

  // Spray lanes, each aimed at our link or at another one
  localparam aln_link_mask_t OurLink = aln_link_mask_t'(1) << LinkIndex;
  localparam aln_link_mask_t OtherLink = aln_link_mask_t'(1) << ((LinkIndex + 1) % NumLinks);

  aln_ring_write_t [SprayLanes-1:0] ring_write;

  always_comb begin
    for (int lane = 0; lane < SprayLanes; lane++) begin
      ring_write[lane].valid = lane_valid_i[lane];
      ring_write[lane].link_select = lane_to_us_i[lane] ? OurLink : OtherLink;
      ring_write[lane].data = lane_cell_i[lane];
    end
  end

  // Link units
  aln_rx_to_tx_t rx_to_tx;
  aln_tx_to_rx_t tx_to_rx;
  aln_tx_to_lmgr_t [NumLinks-1:0] tx_to_lmgr;
  aln_lmgr_to_tx_t [NumLinks-1:0] lmgr_to_tx;
  aln_rx_to_lmgr_t [NumLinks-1:0] rx_to_lmgr;
  aln_lmgr_to_rx_t [NumLinks-1:0] lmgr_to_rx;
  aln_link_state_e [NumLinks-1:0] link_state;
  aln_link_mask_t link_up;
  aln_lmgr_events_t [NumLinks-1:0] lmgr_events;
  aln_tx_status_t status;
  aln_ltx_events_t ltx_events;
  aln_lrx_events_t lrx_events;
  aln_ltx_detail_t ltx_detail;
  aln_lrx_detail_t lrx_detail;
  aln_lmgr_detail_t [NumLinks-1:0] lmgr_detail;
  aln_copy_tag_t rescue_tag;
  // The merge priority bit has no user in this bench
  /* verilator lint_off UNUSEDSIGNAL */
  aln_rx_cell_t rx_cell;
  /* verilator lint_on UNUSEDSIGNAL */

  aln_ltx #(
      .LinkIndex(LinkIndex)
  ) u_ltx (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .regs_i(regs),
      .ring_write_i(ring_write),
      .pcs_tx_strobe_i(pcs_tx_strobe_i),
      .pcs_tx_word_o(pcs_tx_word_o),
      .rx_to_tx_i(rx_to_tx),
      .tx_to_rx_o(tx_to_rx),
      .lmgr_i(lmgr_to_tx[LinkIndex]),
      .lmgr_o(tx_to_lmgr[LinkIndex]),
      .status_o(status),
      .events_o(ltx_events),
      .detail_o(ltx_detail)
  );

  aln_lrx #(
      .LinkIndex(LinkIndex)
  ) u_lrx (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .regs_i(regs),
      .pcs_rx_valid_i(pcs_rx_valid_i),
      .pcs_rx_word_i(pcs_rx_word_i),
      .rx_to_tx_o(rx_to_tx),
      .tx_to_rx_i(tx_to_rx),
      .lmgr_o(rx_to_lmgr[LinkIndex]),
      .lmgr_i(lmgr_to_rx[LinkIndex]),
      .cell_o(rx_cell),
      .cell_pop_i(cell_pop_i),
      .events_o(lrx_events),
      .detail_o(lrx_detail)
  );

  // The other links stay disabled, with their unit ports tied off
  for (genvar link = 0; link < NumLinks; link++) begin : g_tie
    if (link != LinkIndex) begin : g_other
      assign tx_to_lmgr[link] = '0;
      assign rx_to_lmgr[link] = '0;
    end
  end

  aln_lmgr u_lmgr (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .regs_i(regs),
      .tx_i(tx_to_lmgr),
      .tx_o(lmgr_to_tx),
      .rx_i(rx_to_lmgr),
      .rx_o(lmgr_to_rx),
      .link_state_o(link_state),
      .link_up_o(link_up),
      .spray_drained_i(~aln_link_mask_t'(0) ^ (aln_link_mask_t'(!spray_drained_i) << LinkIndex)),
      .rescue_valid_o(rescue_valid_o),
      .rescue_ready_i(rescue_ready_i),
      .rescue_cell_o(rescue_cell_o),
      .rescue_tag_o(rescue_tag),
      .events_o(lmgr_events),
      .detail_o(lmgr_detail)
  );

  // Outputs
  assign full_o = status.full;
  assign xoff_o = status.xoff;
  assign queued_bytes_o = status.queued_bytes;
  assign held_cells_o = status.held_cells;
  assign cell_valid_o = rx_cell.valid;
  assign cell_data_o = rx_cell.data;
  assign link_state_o = link_state[LinkIndex];
  assign link_up_o = link_up[LinkIndex];
  assign rescue_copy_o = rescue_tag.valid;
  assign rescue_copy_link_o = rescue_tag.link;
  assign acked_seq_o = tx_to_lmgr[LinkIndex].acked_seq;
  assign next_transmit_seq_o = tx_to_lmgr[LinkIndex].next_transmit_seq;
  assign next_rcv_seq_o = rx_to_lmgr[LinkIndex].next_rcv_seq;
  assign ltx_events_o = ltx_events;
  assign lrx_events_o = lrx_events;
  assign lmgr_events_o = lmgr_events[LinkIndex];
  assign ltx_detail_o = ltx_detail;
  assign lrx_detail_o = lrx_detail;
  assign lmgr_detail_o = lmgr_detail[LinkIndex];

  // Ring fault injection. The C++ harness calls this between clock edges to
  // flip bits of one stored ring word, the way a particle strike would.
  export "DPI-C" task tb_ring_flip;

  task automatic tb_ring_flip(input int slot, input int word, input aln_ecc_word_t mask);
    case (word)
      0: u_ltx.u_ring.g_word[0].u_ram.memory[slot] ^= mask;
      1: u_ltx.u_ring.g_word[1].u_ram.memory[slot] ^= mask;
      2: u_ltx.u_ring.g_word[2].u_ram.memory[slot] ^= mask;
      3: u_ltx.u_ring.g_word[3].u_ram.memory[slot] ^= mask;
      4: u_ltx.u_ring.g_word[4].u_ram.memory[slot] ^= mask;
      5: u_ltx.u_ring.g_word[5].u_ram.memory[slot] ^= mask;
      6: u_ltx.u_ring.g_word[6].u_ram.memory[slot] ^= mask;
      7: u_ltx.u_ring.g_word[7].u_ram.memory[slot] ^= mask;
      8: u_ltx.u_ring.g_word[8].u_ram.memory[slot] ^= mask;
      9: u_ltx.u_ring.g_word[9].u_ram.memory[slot] ^= mask;
      10: u_ltx.u_ring.g_word[10].u_ram.memory[slot] ^= mask;
      11: u_ltx.u_ring.g_word[11].u_ram.memory[slot] ^= mask;
      12: u_ltx.u_ring.g_word[12].u_ram.memory[slot] ^= mask;
      13: u_ltx.u_ring.g_word[13].u_ram.memory[slot] ^= mask;
      14: u_ltx.u_ring.g_word[14].u_ram.memory[slot] ^= mask;
      15: u_ltx.u_ring.g_word[15].u_ram.memory[slot] ^= mask;
      default: ;
    endcase
  endtask

endmodule
