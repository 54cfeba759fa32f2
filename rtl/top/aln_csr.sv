// APB4 register file of the configuration registers.
// Every access completes in the setup-to-access step with no wait state
// once the block is initialized; until then pready stays low, so an access
// started during reset or initialization simply waits. Unmapped offsets
// answer with pslverr, and writes to read-only registers are ignored.
module aln_csr
  import aln_pkg::*;
  import aln_csr_pkg::*;
#(
    // Every unit takes the configuration; the register file has no table
    // that depends on it.
    /* verilator lint_off UNUSEDPARAM */
    parameter aln_cfg_t Cfg = AlnCfg
    /* verilator lint_on UNUSEDPARAM */
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             init_done_i,
    input  logic             psel_i,
    input  logic             penable_i,
    input  logic             pwrite_i,
    input  logic      [11:0] paddr_i,
    input  logic      [31:0] pwdata_i,
    input  logic      [ 3:0] pstrb_i,
    // Every access is allowed, so the protection attributes are not decoded
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic      [ 2:0] pprot_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic      [31:0] prdata_o,
    output logic             pready_o,
    output logic             pslverr_o,
    output aln_regs_t        regs_o,
    output logic             irq_o
);

  logic [NumRegs-1:0][31:0] value_q;
  logic [NumRegs-1:0] hit;
  logic mapped;
  logic access;
  logic [31:0] byte_mask;
  logic [31:0] read_value;
  logic init_done_q;

  // Initialization gate, registered so pready never follows a reset edge
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_done_q <= 1'b0;
    end else begin
      init_done_q <= init_done_i;
    end
  end

  // Address decode
  always_comb begin
    for (int index = 0; index < NumRegs; index++) begin
      hit[index] = paddr_i[11:2] == RegOffset[index][11:2];
    end
  end

  assign mapped = |hit;
  assign access = psel_i && penable_i && init_done_q;

  always_comb begin
    for (int lane = 0; lane < 4; lane++) begin
      byte_mask[8*lane+:8] = {8{pstrb_i[lane]}};
    end
  end

  // Register storage
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int index = 0; index < NumRegs; index++) begin
        value_q[index] <= RegReset[index];
      end
    end else begin
      for (int index = 0; index < NumRegs; index++) begin
        if (access && pwrite_i && hit[index] && RegAccess[index] == AccessRw) begin
          value_q[index] <= (value_q[index] & ~byte_mask) | (pwdata_i & byte_mask & RegMask[index]);
        end
      end
      value_q[StatusIndex] <= {31'd0, init_done_q};
    end
  end

  // Read mux
  always_comb begin
    read_value = '0;
    for (int index = 0; index < NumRegs; index++) begin
      if (hit[index]) begin
        read_value = value_q[index] & RegMask[index];
      end
    end
  end

  assign prdata_o  = (psel_i && !pwrite_i) ? read_value : '0;
  assign pready_o  = init_done_q;
  assign pslverr_o = access && !mapped;
  assign irq_o     = 1'b0;

  // Register values toward the units
  always_comb begin
    regs_o                      = '0;
    regs_o.card_id              = aln_card_t'(value_q[CardIdIndex]);
    regs_o.link_enable          = aln_link_mask_t'(value_q[LinkEnableIndex]);
    regs_o.ack_latency          = value_q[AckLatencyIndex][15:0];
    regs_o.replay_timeout       = value_q[ReplayTimeoutIndex][15:0];
    regs_o.align_interval       = value_q[AlignIntervalIndex][15:0];
    regs_o.align_loss_cycles    = value_q[AlignLossIndex][15:0];
    regs_o.flow_refresh         = value_q[FlowRefreshIndex][15:0];
    regs_o.handshake_timeout    = value_q[HandshakeTimeoutIndex][15:0];
    regs_o.credit_quantum_log2  = value_q[CreditQuantumIndex][3:0];
    regs_o.allowance_cap        = aln_bytes_t'(value_q[AllowanceCapIndex]);
    regs_o.need_cap             = aln_bytes_t'(value_q[NeedCapIndex]);
    regs_o.level_high_on        = aln_bytes_t'(value_q[LevelHighOnIndex]);
    regs_o.level_high_off       = aln_bytes_t'(value_q[LevelHighOffIndex]);
    regs_o.voq_state_pack_timer = value_q[VoqStatePackIndex][15:0];
    regs_o.voq_refresh_step     = value_q[VoqRefreshStepIndex][15:0];
    regs_o.credit_pack_timer    = value_q[CreditPackIndex][15:0];
    regs_o.credit_refresh       = value_q[CreditRefreshIndex][15:0];
    regs_o.window_cells         = value_q[WindowCellsIndex][8:0];
    regs_o.pool_bytes           = value_q[PoolBytesIndex][23:0];
    regs_o.reorder_timeout      = value_q[ReorderTimeoutIndex][23:0];
    regs_o.reach_age_timeout    = value_q[ReachAgeIndex][23:0];
    regs_o.source_lost_timeout  = value_q[SourceLostIndex][23:0];
    regs_o.port_rate            = value_q[PortRateIndex][15:0];
    regs_o.root_rate            = value_q[RootRateIndex][15:0];
    regs_o.damp_penalty         = value_q[DampPenaltyIndex][15:0];
    regs_o.damp_suppress        = value_q[DampSuppressIndex][15:0];
    regs_o.damp_reuse           = value_q[DampReuseIndex][15:0];
    regs_o.damp_decay_cycles    = value_q[DampDecayIndex][15:0];
    regs_o.damp_ceiling         = value_q[DampCeilingIndex][15:0];
    regs_o.err_window           = value_q[ErrWindowIndex][23:0];
    regs_o.err_threshold        = value_q[ErrThresholdIndex][15:0];
    regs_o.audit_interval       = value_q[AuditIntervalIndex][23:0];

    // Per-port and per-source tables sit at consecutive indices
    for (int port = 0; port < NumPorts; port++) begin
      regs_o.class_strict[port] = value_q[ClassStrict0Index+port][NumClasses-1:0];
      for (int tclass = 0; tclass < NumClasses; tclass++) begin
        regs_o.class_weight[port][tclass] =
            value_q[ClassWeight0LoIndex+2*port+tclass/4][8*(tclass%4)+:8];
      end
    end
    for (int card = 0; card < NumCards; card++) begin
      regs_o.source_weight[card] = value_q[SourceWeight0Index+card/4][8*(card%4)+:8];
    end
  end

`ifndef SYNTHESIS
  // APB4 handshake rules
  assert property (@(posedge clk_i) disable iff (!rst_ni) penable_i |-> psel_i)
  else $error("penable without psel");
  assert property (@(posedge clk_i) disable iff (!rst_ni) psel_i && !penable_i |=> penable_i)
  else $error("setup phase not followed by access phase");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      psel_i && penable_i && !pready_o |=> psel_i && penable_i && $stable(
      paddr_i
  ) && $stable(
      pwrite_i
  ) && $stable(
      pwdata_i
  ))
  else $error("APB access changed while waiting");
  assert property (@(posedge clk_i) pready_o |-> init_done_q)
  else $error("pready before initialization finished");
`endif

endmodule
