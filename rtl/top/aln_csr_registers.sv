// APB4 front end of the register block: address decode, handshake, the
// configuration registers and the counter snapshot window. Configuration
// registers sit in flops and complete without wait states, while a read of
// CNT_VALUE_LO/HI waits for the snapshot that the last CNT_SELECT write
// started. We read our own registers here, and the status block returns the
// rest as a registered word that is merged at prdata.
module aln_csr_registers
  import aln_pkg::*;
  import aln_csr_pkg::*;
(
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             init_done_i,
    input  logic             psel_i,
    input  logic             penable_i,
    input  logic             pwrite_i,
    input  logic      [11:0] paddr_i,
    input  logic      [31:0] pwdata_i,
    input  logic      [ 3:0] pstrb_i,
    output logic      [31:0] prdata_o,
    output logic             pready_o,
    output logic             pslverr_o,
    output aln_regs_t        regs_o,

    // Read data of the status block, registered there
    input logic [31:0] status_read_i,

    // Initialization of the counter tables
    input  logic       sweep_init_done_i,
    input  logic [1:0] cell_init_done_i,
    input  logic       timeout_init_done_i,
    input  logic       release_init_done_i,
    output logic       init_done_o,

    // Snapshot requests and answers
    output logic                                                      link_request_o,
    output logic                                                      context_request_o,
    output logic [               8:0]                                 select_entry_o,
    output logic [               5:0]                                 select_counter_o,
    input  logic                                                      link_done_i,
    input  logic [     CountBits-1:0]                                 link_value_i,
    input  logic [               1:0][NumCtxCells-1:0][CountBits-1:0] cell_row_i,
    input  logic [NumCtxTimeouts-1:0][  CountBits-1:0]                timeout_row_i,
    input  logic [NumCtxReleases-1:0][  CountBits-1:0]                release_row_i,

    // Error capture controls
    output logic [NumErrors-1:0] status_clear_o,
    output logic [NumErrors-1:0] rearm_o,
    output logic [NumErrors-1:0] enable_o
);

  typedef logic [CountBits-1:0] count_t;

  logic [NumRegs-1:0][31:0] value_q;
  logic [NumRegs-1:0] hit;
  logic mapped;
  logic ready_q;
  logic own_init_done;
  logic access;
  logic access_done;
  logic write_done;
  logic value_wait;
  logic value_read_q;
  logic pending_late_q;
  logic unmapped_q;
  logic [31:0] read_q;
  logic [31:0] byte_mask;
  logic arm_buffer_q;
  logic arm_ring_q;
  logic [31:0] read_value;

  // Snapshot window
  logic select_table;
  logic [8:0] select_entry;
  logic [5:0] select_counter;
  logic select_written_q;
  logic snapshot_pending_q;
  logic link_pending_q;
  count_t snapshot_value_q;
  logic link_request;
  logic context_request;
  logic context_fetch_q;
  logic [5:0] context_counter_q;
  logic empty_request;
  count_t context_value;

  // Initialization gate, registered so pready never follows a reset edge
  assign own_init_done = sweep_init_done_i & (&cell_init_done_i) & timeout_init_done_i &
      release_init_done_i;
  assign init_done_o = own_init_done;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= init_done_i & own_init_done;
    end
  end

  // Address decode
  always_comb begin
    for (int index = 0; index < NumRegs; index++) begin
      hit[index] = paddr_i[11:2] == RegOffset[index][11:2];
    end
  end

  assign mapped = |hit;

  // A read of the snapshot value waits while the snapshot is being taken, and
  // one cycle longer because the read data is registered a cycle ahead.
  assign value_wait = value_read_q && (snapshot_pending_q || pending_late_q);
  assign access = psel_i && penable_i && ready_q;
  assign access_done = access && !value_wait;
  assign write_done = access_done && pwrite_i;

  always_comb begin
    for (int lane = 0; lane < 4; lane++) begin
      byte_mask[8*lane+:8] = {8{pstrb_i[lane]}};
    end
  end

  // Configuration storage
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int index = 0; index < NumRegs; index++) begin
        value_q[index] <= (RegAccess[index] == AccessRw) ? RegReset[index] : '0;
      end
    end else begin
      for (int index = 0; index < NumRegs; index++) begin
        if (write_done && hit[index] && RegAccess[index] == AccessRw) begin
          value_q[index] <= (value_q[index] & ~byte_mask) | (pwdata_i & byte_mask & RegMask[index]);
        end
      end
    end
  end

  // Injection arm pulses, in step with the field values they use
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arm_buffer_q <= 1'b0;
      arm_ring_q   <= 1'b0;
    end else begin
      arm_buffer_q <= write_done && hit[EccInjectArmIndex] && pstrb_i[0] && pwdata_i[0];
      arm_ring_q   <= write_done && hit[EccInjectArmIndex] && pstrb_i[0] && pwdata_i[1];
    end
  end

  // Write-one-to-clear bits
  assign status_clear_o = (write_done && hit[IntStatusIndex]) ?
      NumErrors'(pwdata_i & byte_mask) : '0;
  assign rearm_o = (write_done && hit[CaptureValidIndex]) ? NumErrors'(pwdata_i & byte_mask) : '0;
  assign enable_o = value_q[IntEnableIndex][NumErrors-1:0];

  // Snapshot window. A link snapshot still on its way when another select
  // is written is ignored, so the window always shows the latest select.
  assign select_table = value_q[CntSelectIndex][24];
  assign select_entry = value_q[CntSelectIndex][16:8];
  assign select_counter = value_q[CntSelectIndex][5:0];
  assign link_request = select_written_q && !select_table &&
      32'(select_entry) < NumLinks && 32'(select_counter) < NumLinkCounters;
  assign context_request = select_written_q && select_table &&
      32'(select_entry) < NumContexts && 32'(select_counter) < NumCtxCounters;
  assign empty_request = select_written_q && !link_request && !context_request;

  assign link_request_o = link_request;
  assign context_request_o = context_request;
  assign select_entry_o = select_entry;
  assign select_counter_o = select_counter;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      select_written_q   <= 1'b0;
      snapshot_pending_q <= 1'b0;
      link_pending_q     <= 1'b0;
      snapshot_value_q   <= '0;
      context_fetch_q    <= 1'b0;
      context_counter_q  <= '0;
    end else begin
      select_written_q <= write_done && hit[CntSelectIndex];
      context_fetch_q  <= context_request;
      if (context_request) begin
        context_counter_q <= select_counter;
      end
      if (select_written_q) begin
        link_pending_q <= link_request;
      end else if (link_done_i) begin
        link_pending_q <= 1'b0;
      end

      if (write_done && hit[CntSelectIndex]) begin
        snapshot_pending_q <= 1'b1;
      end else if (empty_request) begin
        snapshot_pending_q <= 1'b0;
        snapshot_value_q   <= '0;
      end else if (link_done_i && link_pending_q && !select_written_q) begin
        snapshot_pending_q <= 1'b0;
        snapshot_value_q   <= link_value_i;
      end else if (context_fetch_q && !select_written_q) begin
        snapshot_pending_q <= 1'b0;
        snapshot_value_q   <= context_value;
      end
    end
  end

  // The two cell lanes count into separate tables, so a cell counter is
  // the sum of both.
  always_comb begin
    context_value = '0;
    for (int counter = 0; counter < NumCtxCounters; counter++) begin
      if (context_counter_q == 6'(counter)) begin
        case (CtxCounterGroup[counter])
          0:
          context_value = cell_row_i[0][CtxCounterColumn[counter]] +
              cell_row_i[1][CtxCounterColumn[counter]];
          1: context_value = timeout_row_i[CtxCounterColumn[counter]];
          default: context_value = release_row_i[CtxCounterColumn[counter]];
        endcase
      end
    end
  end

  // Read mux of the configuration, identity and snapshot registers
  // Every register's value is built without the address, and the address
  // only selects. The selection is an AND-OR over one-hot hits, so it
  // synthesizes as a balanced tree rather than a chain of priority muxes.
  logic [NumRegs-1:0][31:0] reg_value;

  always_comb begin
    for (int index = 0; index < NumRegs; index++) begin
      reg_value[index] = (RegAccess[index] == AccessRw) ? value_q[index] & RegMask[index] : '0;
    end
    reg_value[IdIndex]         = IdReset;
    reg_value[StatusIndex]     = 32'(ready_q);
    reg_value[CntValueLoIndex] = snapshot_value_q[31:0];
    reg_value[CntValueHiIndex] = 32'(snapshot_value_q[CountBits-1:32]);
  end

  for (genvar position = 0; position < 32; position++) begin : g_read_bit
    logic [NumRegs-1:0] column;

    always_comb begin
      for (int index = 0; index < NumRegs; index++) begin
        column[index] = hit[index] & reg_value[index][position];
      end
    end

    assign read_value[position] = |column;
  end

  // Read data and the error response are registered from the decode of every
  // cycle of a transfer, so the access phase returns what the address showed
  // one cycle earlier and no port-to-port path is left.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q         <= '0;
      unmapped_q     <= 1'b0;
      value_read_q   <= 1'b0;
      pending_late_q <= 1'b0;
    end else begin
      read_q <= (psel_i && !pwrite_i && !access_done) ? read_value : '0;
      unmapped_q <= psel_i && !access_done && !mapped;
      value_read_q   <= psel_i && !pwrite_i && !access_done &&
          (hit[CntValueLoIndex] || hit[CntValueHiIndex]);
      pending_late_q <= snapshot_pending_q;
    end
  end

  // Both halves of the read data are registered, and at most one of them is
  // non-zero, so they merge with an OR.
  assign prdata_o  = read_q | status_read_i;
  assign pready_o  = ready_q && !value_wait;
  assign pslverr_o = unmapped_q;

  // Register values toward the units
  always_comb begin
    regs_o = '0;
    regs_o.card_id = aln_card_t'(value_q[CardIdIndex]);
    regs_o.link_enable = aln_link_mask_t'(value_q[LinkEnableIndex]);
    regs_o.ack_latency = value_q[AckLatencyIndex][15:0];
    regs_o.replay_timeout = value_q[ReplayTimeoutIndex][15:0];
    regs_o.align_interval = value_q[AlignIntervalIndex][15:0];
    regs_o.align_loss_cycles = value_q[AlignLossIndex][15:0];
    regs_o.flow_refresh = value_q[FlowRefreshIndex][15:0];
    regs_o.handshake_timeout = value_q[HandshakeTimeoutIndex][15:0];
    regs_o.credit_quantum_log2 = value_q[CreditQuantumIndex][3:0];
    regs_o.allowance_cap = aln_bytes_t'(value_q[AllowanceCapIndex]);
    regs_o.need_cap = aln_bytes_t'(value_q[NeedCapIndex]);
    regs_o.level_high_on = aln_bytes_t'(value_q[LevelHighOnIndex]);
    regs_o.level_high_off = aln_bytes_t'(value_q[LevelHighOffIndex]);
    regs_o.voq_state_pack_timer = value_q[VoqStatePackIndex][15:0];
    regs_o.voq_refresh_step = value_q[VoqRefreshStepIndex][15:0];
    regs_o.credit_pack_timer = value_q[CreditPackIndex][15:0];
    regs_o.credit_refresh = value_q[CreditRefreshIndex][15:0];
    regs_o.window_cells = value_q[WindowCellsIndex][8:0];
    regs_o.pool_bytes = value_q[PoolBytesIndex][23:0];
    regs_o.reorder_timeout = value_q[ReorderTimeoutIndex][23:0];
    regs_o.reach_age_timeout = value_q[ReachAgeIndex][23:0];
    regs_o.source_lost_timeout = value_q[SourceLostIndex][23:0];
    regs_o.port_rate = value_q[PortRateIndex][15:0];
    regs_o.root_rate = value_q[RootRateIndex][15:0];
    regs_o.damp_penalty = value_q[DampPenaltyIndex][15:0];
    regs_o.damp_suppress = value_q[DampSuppressIndex][15:0];
    regs_o.damp_reuse = value_q[DampReuseIndex][15:0];
    regs_o.damp_decay_cycles = value_q[DampDecayIndex][15:0];
    regs_o.damp_ceiling = value_q[DampCeilingIndex][15:0];
    regs_o.err_window = value_q[ErrWindowIndex][23:0];
    regs_o.err_threshold = value_q[ErrThresholdIndex][15:0];
    regs_o.audit_interval = value_q[AuditIntervalIndex][23:0];
    regs_o.ecc_inject = '{
        arm_buffer: arm_buffer_q,
        arm_ring: arm_ring_q,
        link: value_q[EccInjectIndex][28:24],
        double_bit: value_q[EccInjectIndex][20],
        word: value_q[EccInjectIndex][19:16],
        bit1: value_q[EccInjectIndex][15:8],
        bit0: value_q[EccInjectIndex][7:0]
    };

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
  assert property (@(posedge clk_i) pready_o |-> ready_q)
  else $error("pready before initialization finished");

  // Snapshot window
  // A new select abandons the snapshot on its way, so it ends the wait too
  snapshot_completes :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      snapshot_pending_q && !select_written_q |->
      ##[0:NumLinks+4] (!snapshot_pending_q || select_written_q))
  else $error("counter snapshot did not complete");
`endif

endmodule
