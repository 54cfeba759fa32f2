// Source tags of the WFQ choice. Each source has its own narrow RAM with one
// tag per (port, class) row, so a whole row is read in one cycle for the
// choice while a tag update reads and writes a single RAM. Two update lanes
// run side by side, one for grants and the wrap sweep and one for refunds,
// each advancing a tag by bytes times a constant reciprocal of the weight and
// passing the class part on. Beside each tag a carry holds the part of a
// refund that would have taken the tag below the virtual time, and the next
// grant of the flow is charged that much less. The lanes never touch one
// source or one row in the same cycle.
module aln_csched_wfq_tags
  import aln_pkg::*;
  import aln_csched_pkg::*;
#(
    parameter int unsigned TagBits = 32
) (
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    // Only the weights are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  aln_regs_t                            regs_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                 init_done_o,
    input  grant_t                               grant_i,
    input  grant_t                               refund_i,
    input  logic                                 read_valid_i,
    input  row_t                                 read_row_i,
    output logic      [Sources-1:0][TagBits-1:0] read_tags_o,
    output logic      [TagBits-1:0]              read_time_o,
    output logic      [Sources-1:0]              read_taken_o,
    input  flow_t                                check_flow_i,
    output logic                                 check_busy_o,
    output logic                                 class_grant_o,
    output row_t                                 class_grant_row_o,
    output logic      [TagBits-1:0]              class_grant_advance_o,
    output logic                                 class_refund_o,
    output row_t                                 class_refund_row_o,
    output logic      [TagBits-1:0]              class_refund_advance_o
);

  localparam int unsigned Rows = RowsPerSource;
  localparam int unsigned Lanes = 2;
  localparam int unsigned GrantLane = 0;
  localparam int unsigned RefundLane = 1;
  localparam int unsigned BytesBits = ByteCountBits;
  localparam int unsigned HalfBits = BytesBits / 2;
  localparam int unsigned RecipBits = 21;
  localparam int unsigned AdvanceShift = 16;
  localparam int unsigned ProductBits = HalfBits + RecipBits;
  localparam int unsigned SumBits = ProductBits + HalfBits + 1;
  localparam int unsigned RefundDepth = 8;
  localparam int unsigned SweepInterval = 16;
  localparam int unsigned ForwardDepth = 3;
  localparam int unsigned HistoryDepth = 8;
  localparam int unsigned CarryBits = 20;

  typedef logic [TagBits-1:0] tag_t;
  typedef logic [CarryBits-1:0] carry_t;
  typedef logic [BytesBits-1:0] bytes_t;
  typedef logic [RecipBits-1:0] recip_t;
  typedef logic [ProductBits-1:0] product_t;

  typedef enum logic [1:0] {
    KindGrant  = 2'd0,
    KindRefund = 2'd1,
    KindSweep  = 2'd2
  } kind_e;

  typedef struct packed {
    logic valid;
    kind_e kind;
    flow_t flow;
    bytes_t bytes;
  } event_t;

  typedef struct packed {
    logic valid;
    kind_e kind;
    flow_t flow;
  } step_t;

  typedef struct packed {
    flow_t flow;
    bytes_t bytes;
  } refund_t;

  typedef struct packed {
    logic valid;
    flow_t flow;
    tag_t tag;
    carry_t carry;
  } write_t;

  // round(2^20 / weight), a weight of 0 counting as 1
  function automatic recip_t [255:0] reciprocals();
    recip_t [255:0] values;
    for (int weight = 0; weight < 256; weight++) begin
      int divisor;
      divisor = (weight == 0) ? 1 : weight;
      values[weight] = recip_t'(((1 << 20) + divisor / 2) / divisor);
    end
    return values;
  endfunction

  localparam recip_t [255:0] Reciprocal = reciprocals();

  function automatic bytes_t bytes_of(grant_bytes_t bytes);
    return (bytes > grant_bytes_t'({BytesBits{1'b1}})) ? '1 : bytes_t'(bytes);
  endfunction

  function automatic logic ahead(tag_t tag, tag_t time_value);
    tag_t difference;
    difference = tag - time_value;
    return !difference[TagBits-1];
  endfunction

  function automatic carry_t saturated(tag_t sum);
    return (sum[TagBits-1:CarryBits] != '0) ? '1 : carry_t'(sum);
  endfunction

  function automatic tag_t advance_of(product_t low, product_t high);
    logic [SumBits-1:0] sum;
    sum = (SumBits'(high) << HalfBits) + SumBits'(low);
    return tag_t'(sum >> AdvanceShift);
  endfunction

  // RAM clear after reset
  logic init_done_q;
  row_t init_row_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_done_q <= 1'b0;
      init_row_q  <= '0;
    end else if (!init_done_q) begin
      init_row_q <= init_row_q + 1'b1;
      if (init_row_q == row_t'(Rows - 1)) init_done_q <= 1'b1;
    end
  end

  assign init_done_o = init_done_q;

  // Event choice
  // Grants never come in two cycles in a row, so a due sweep waits at most
  // one cycle. A refund waits while the grant lane holds its source or, for
  // a grant, its row, and one that finds the queue full still refunds the
  // shapers, only its tag part is lost.
  grant_t grant_q;
  logic refund_valid;
  logic refund_pop;
  refund_t refund_head;
  // A full queue is allowed, so its ready and count are left unread
  /* verilator lint_off UNUSEDSIGNAL */
  logic refund_ready;
  logic [$clog2(RefundDepth+1)-1:0] refund_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [$clog2(SweepInterval)-1:0] sweep_timer_q;
  logic sweep_due_q;
  flow_t sweep_flow_q;
  logic sweep_take;
  event_t grant_next;
  event_t refund_next;
  logic refund_blocked;

  aln_fifo #(
      .data_t(refund_t),
      .Depth (RefundDepth)
  ) u_refunds (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (refund_i.valid),
      .in_ready_o (refund_ready),
      .in_data_i  ('{flow : refund_i.flow, bytes: bytes_of(refund_i.bytes)}),
      .out_valid_o(refund_valid),
      .out_ready_i(refund_pop),
      .out_data_o (refund_head),
      .count_o    (refund_count)
  );

  assign sweep_take = init_done_q && !grant_q.valid && sweep_due_q;

  always_comb begin
    grant_next = '0;
    if (init_done_q) begin
      if (grant_q.valid) begin
        grant_next = '{
            valid: 1'b1,
            kind: KindGrant,
            flow : grant_q.flow,
            bytes: bytes_of(grant_q.bytes)
        };
      end else if (sweep_due_q) begin
        grant_next = '{valid: 1'b1, kind: KindSweep, flow : sweep_flow_q, bytes: '0};
      end
    end
  end

  assign refund_blocked = grant_next.valid &&
      (grant_next.flow.source == refund_head.flow.source ||
       (grant_next.kind == KindGrant &&
        grant_next.flow.row == refund_head.flow.row));
  assign refund_pop = init_done_q && !refund_blocked;

  always_comb begin
    refund_next = '0;
    if (refund_valid && refund_pop) begin
      refund_next = '{
          valid: 1'b1,
          kind: KindRefund,
          flow : refund_head.flow,
          bytes: refund_head.bytes
      };
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      grant_q <= '0;
      sweep_timer_q <= '0;
      sweep_due_q <= 1'b0;
      sweep_flow_q <= '0;
    end else begin
      grant_q <= grant_i;
      sweep_timer_q <= sweep_timer_q + 1'b1;
      if (sweep_take) begin
        sweep_due_q  <= 1'b0;
        sweep_flow_q <= sweep_flow_q + 1'b1;
      end else if (sweep_timer_q == '1) begin
        sweep_due_q <= 1'b1;
      end
    end
  end

  // Read stage: each event takes its source's RAM, the row read takes the rest
  event_t [  Lanes-1:0] event_q;
  tag_t   [Sources-1:0] ram_data;
  carry_t [Sources-1:0] carry_data;
  write_t [  Lanes-1:0] write_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_q <= '0;
    end else begin
      event_q[GrantLane]  <= grant_next;
      event_q[RefundLane] <= refund_next;
    end
  end

  for (genvar source = 0; source < Sources; source++) begin : g_ram
    logic [Lanes-1:0] event_read;
    logic [Lanes-1:0] lane_write;
    row_t event_row;
    row_t write_row;
    tag_t write_tag;
    carry_t write_carry;

    for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane
      assign event_read[lane] = event_q[lane].valid && event_q[lane].flow.source == source_t'(source);
      assign lane_write[lane] = write_q[lane].valid && write_q[lane].flow.source == source_t'(source);
    end

    assign event_row = event_read[GrantLane] ? event_q[GrantLane].flow.row :
        event_q[RefundLane].flow.row;
    assign write_row = lane_write[GrantLane] ? write_q[GrantLane].flow.row :
        write_q[RefundLane].flow.row;
    assign write_tag = lane_write[GrantLane] ? write_q[GrantLane].tag : write_q[RefundLane].tag;
    assign write_carry = lane_write[GrantLane] ? write_q[GrantLane].carry :
        write_q[RefundLane].carry;

    aln_ram_1r1w #(
        .Depth (Rows),
        .data_t(tag_t)
    ) u_tags (
        .clk_i    (clk_i),
        .wr_en_i  (!init_done_q || |lane_write),
        .wr_addr_i(init_done_q ? write_row : init_row_q),
        .wr_data_i(init_done_q ? write_tag : '0),
        .rd_en_i  (|event_read || read_valid_i),
        .rd_addr_i(|event_read ? event_row : read_row_i),
        .rd_data_o(ram_data[source])
    );

    // Only the tag updates read the carries
    aln_ram_1r1w #(
        .Depth (Rows),
        .data_t(carry_t)
    ) u_carries (
        .clk_i    (clk_i),
        .wr_en_i  (!init_done_q || |lane_write),
        .wr_addr_i(init_done_q ? write_row : init_row_q),
        .wr_data_i(init_done_q ? write_carry : '0),
        .rd_en_i  (|event_read),
        .rd_addr_i(event_row),
        .rd_data_o(carry_data[source])
    );
  end

  // Weight stage
  tag_t [Rows-1:0] row_time_q;
  event_t [Lanes-1:0] event_s2_q;
  recip_t [Lanes-1:0] source_recip_q;
  recip_t [Lanes-1:0] class_recip_q;
  logic [Sources-1:0] read_taken_q;
  tag_t read_time_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_s2_q <= '0;
      source_recip_q <= '0;
      class_recip_q <= '0;
      read_taken_q <= '0;
      read_time_q <= '0;
    end else begin
      event_s2_q   <= event_q;
      read_taken_q <= '0;
      for (int lane = 0; lane < Lanes; lane++) begin
        source_recip_q[lane] <= Reciprocal[regs_i.source_weight[event_q[lane].flow.source]];
        class_recip_q[lane] <= Reciprocal[regs_i.class_weight[event_q[lane].flow.row[RowBits-1:ClassBits]][event_q[lane].flow.row[ClassBits-1:0]]];
        if (event_q[lane].valid) read_taken_q[event_q[lane].flow.source] <= 1'b1;
      end
      read_time_q <= row_time_q[read_row_i];
    end
  end

  assign read_tags_o  = ram_data;
  assign read_time_o  = read_time_q;
  assign read_taken_o = read_taken_q;

  // Multiply stage
  step_t [Lanes-1:0] event_s3_q;
  tag_t [Lanes-1:0] tag_s3_q;
  carry_t [Lanes-1:0] carry_s3_q;
  product_t [Lanes-1:0] source_low_q;
  product_t [Lanes-1:0] source_high_q;
  product_t [Lanes-1:0] class_low_q;
  product_t [Lanes-1:0] class_high_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_s3_q <= '0;
      tag_s3_q <= '0;
      carry_s3_q <= '0;
      source_low_q <= '0;
      source_high_q <= '0;
      class_low_q <= '0;
      class_high_q <= '0;
    end else begin
      for (int lane = 0; lane < Lanes; lane++) begin
        event_s3_q[lane] <= '{
            valid: event_s2_q[lane].valid,
            kind: event_s2_q[lane].kind,
            flow : event_s2_q[lane].flow
        };
        tag_s3_q[lane] <= ram_data[event_s2_q[lane].flow.source];
        carry_s3_q[lane] <= carry_data[event_s2_q[lane].flow.source];
        source_low_q[lane] <= product_t'(event_s2_q[lane].bytes[HalfBits-1:0]) *
            product_t'(source_recip_q[lane]);
        source_high_q[lane] <= product_t'(event_s2_q[lane].bytes[BytesBits-1:HalfBits]) *
            product_t'(source_recip_q[lane]);
        class_low_q[lane] <= product_t'(event_s2_q[lane].bytes[HalfBits-1:0]) *
            product_t'(class_recip_q[lane]);
        class_high_q[lane] <= product_t'(event_s2_q[lane].bytes[BytesBits-1:HalfBits]) *
            product_t'(class_recip_q[lane]);
      end
    end
  end

  // Advance stage
  step_t  [Lanes-1:0] event_s4_q;
  tag_t   [Lanes-1:0] tag_s4_q;
  carry_t [Lanes-1:0] carry_s4_q;
  tag_t   [Lanes-1:0] source_advance_q;
  tag_t   [Lanes-1:0] class_advance_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_s4_q <= '0;
      tag_s4_q <= '0;
      carry_s4_q <= '0;
      source_advance_q <= '0;
      class_advance_q <= '0;
    end else begin
      event_s4_q <= event_s3_q;
      tag_s4_q   <= tag_s3_q;
      carry_s4_q <= carry_s3_q;
      for (int lane = 0; lane < Lanes; lane++) begin
        source_advance_q[lane] <= advance_of(source_low_q[lane], source_high_q[lane]);
        class_advance_q[lane]  <= advance_of(class_low_q[lane], class_high_q[lane]);
      end
    end
  end

  // Update stage
  // The RAM word was read three cycles ago, so the writes of those cycles and
  // of this one are forwarded, the newest first.
  write_t [HistoryDepth-1:0][Lanes-1:0] history_q;
  tag_t [Lanes-1:0] current;
  carry_t [Lanes-1:0] current_carry;
  tag_t [Lanes-1:0] row_time;
  tag_t [Lanes-1:0] start;
  tag_t [Lanes-1:0] rest;
  tag_t [Lanes-1:0] carry_sum;
  tag_t [Lanes-1:0] carry_left;
  tag_t [Lanes-1:0] charged;
  tag_t [Lanes-1:0] updated;
  carry_t [Lanes-1:0] updated_carry;
  logic [Lanes-1:0] current_ahead;
  logic [Lanes-1:0] rest_ahead;
  logic [Lanes-1:0] carry_covers;

  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      current[lane] = tag_s4_q[lane];
      current_carry[lane] = carry_s4_q[lane];
      for (int depth = ForwardDepth - 1; depth >= 0; depth--) begin
        for (int other = 0; other < Lanes; other++) begin
          if (history_q[depth][other].valid &&
              history_q[depth][other].flow == event_s4_q[lane].flow) begin
            current[lane] = history_q[depth][other].tag;
            current_carry[lane] = history_q[depth][other].carry;
          end
        end
      end
      for (int other = 0; other < Lanes; other++) begin
        if (write_q[other].valid && write_q[other].flow == event_s4_q[lane].flow) begin
          current[lane] = write_q[other].tag;
          current_carry[lane] = write_q[other].carry;
        end
      end

      row_time[lane] = row_time_q[event_s4_q[lane].flow.row];
      // The sums for both outcomes of each compare are formed beside it, which
      // keeps a single add on the path after the forwarding mux, or one add
      // of three terms where the carry joins it
      current_ahead[lane] = ahead(current[lane], row_time[lane]);
      start[lane] = current_ahead[lane] ? current[lane] : row_time[lane];
      rest[lane] = current[lane] - source_advance_q[lane];
      rest_ahead[lane] = ahead(current[lane] - source_advance_q[lane], row_time[lane]);

      // The part of a refund below the virtual time goes to the carry, all
      // of it when the tag is already behind
      carry_sum[lane] = current_ahead[lane] ?
          tag_t'(current_carry[lane]) + row_time[lane] + source_advance_q[lane] - current[lane] :
          tag_t'(current_carry[lane]) + source_advance_q[lane];

      // Grant less the carry
      carry_left[lane] = tag_t'(current_carry[lane]) - source_advance_q[lane];
      carry_covers[lane] = !carry_left[lane][TagBits-1];
      charged[lane] = current_ahead[lane] ?
          current[lane] + source_advance_q[lane] - tag_t'(current_carry[lane]) :
          row_time[lane] + source_advance_q[lane] - tag_t'(current_carry[lane]);

      unique case (event_s4_q[lane].kind)
        KindGrant: begin
          updated[lane] = carry_covers[lane] ? start[lane] : charged[lane];
          updated_carry[lane] = carry_covers[lane] ? carry_t'(carry_left[lane]) : '0;
        end
        KindRefund: begin
          updated[lane] = rest_ahead[lane] ? rest[lane] : row_time[lane];
          updated_carry[lane] = rest_ahead[lane] ? current_carry[lane] : saturated(carry_sum[lane]);
        end
        default: begin
          updated[lane] = start[lane];
          updated_carry[lane] = current_carry[lane];
        end
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_q <= '0;
      history_q <= '0;
      row_time_q <= '0;
      class_grant_o <= 1'b0;
      class_grant_row_o <= '0;
      class_grant_advance_o <= '0;
      class_refund_o <= 1'b0;
      class_refund_row_o <= '0;
      class_refund_advance_o <= '0;
    end else begin
      for (int lane = 0; lane < Lanes; lane++) begin
        write_q[lane].valid <= event_s4_q[lane].valid;
        write_q[lane].flow  <= event_s4_q[lane].flow;
        write_q[lane].tag   <= updated[lane];
        write_q[lane].carry <= updated_carry[lane];
      end
      history_q <= {history_q[HistoryDepth-2:0], write_q};
      if (event_s4_q[GrantLane].valid && event_s4_q[GrantLane].kind == KindGrant) begin
        row_time_q[event_s4_q[GrantLane].flow.row] <= start[GrantLane];
      end
      class_grant_o <= event_s4_q[GrantLane].valid && event_s4_q[GrantLane].kind == KindGrant;
      class_grant_row_o <= event_s4_q[GrantLane].flow.row;
      class_grant_advance_o <= class_advance_q[GrantLane];
      class_refund_o <= event_s4_q[RefundLane].valid;
      class_refund_row_o <= event_s4_q[RefundLane].flow.row;
      class_refund_advance_o <= class_advance_q[RefundLane];
    end
  end

  // Flows with a tag update in flight or written in the last cycles
  function automatic logic holds(step_t step);
    return step.valid && step.kind != KindSweep && step.flow == check_flow_i;
  endfunction

  always_comb begin
    check_busy_o = (grant_i.valid && grant_i.flow == check_flow_i) ||
        (grant_q.valid && grant_q.flow == check_flow_i);
    for (int lane = 0; lane < Lanes; lane++) begin
      if (holds(
              '{valid: event_q[lane].valid, kind: event_q[lane].kind, flow : event_q[lane].flow}
          ) || holds(
              '{
                  valid: event_s2_q[lane].valid,
                  kind: event_s2_q[lane].kind,
                  flow : event_s2_q[lane].flow
              }
          ) || holds(
              event_s3_q[lane]
          ) || holds(
              event_s4_q[lane]
          ) || (write_q[lane].valid && write_q[lane].flow == check_flow_i)) begin
        check_busy_o = 1'b1;
      end
      for (int depth = 0; depth < HistoryDepth; depth++) begin
        if (history_q[depth][lane].valid && history_q[depth][lane].flow == check_flow_i) begin
          check_busy_o = 1'b1;
        end
      end
    end
  end

`ifndef SYNTHESIS
  // Lint reads disable iff as a synchronous use of the reset, which it is not
  /* verilator lint_off SYNCASYNCNET */
  no_event_before_init :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !init_done_q |-> !grant_i.valid && !refund_i.valid)
  else $error("aln_csched_wfq_tags: tag update before the RAMs were cleared");

  lanes_apart :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      event_q[GrantLane].valid && event_q[RefundLane].valid |->
      event_q[GrantLane].flow.source != event_q[RefundLane].flow.source)
  else $error("aln_csched_wfq_tags: both lanes on one source");

  row_time_forward :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      event_s4_q[GrantLane].valid && event_s4_q[GrantLane].kind == KindGrant |->
      ahead(
      start[GrantLane], row_time[GrantLane]
  ))
  else $error("aln_csched_wfq_tags: virtual time moved backwards");

  grant_charge_not_negative :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      event_s4_q[GrantLane].valid && event_s4_q[GrantLane].kind == KindGrant |->
      ahead(
      updated[GrantLane], start[GrantLane]
  ))
  else $error("aln_csched_wfq_tags: grant took the tag below its start");

  grants_apart :
  assert property (@(posedge clk_i) disable iff (!rst_ni) grant_i.valid |=> !grant_i.valid)
  else $error("aln_csched_wfq_tags: grants in two cycles in a row");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
