// Queue in a 1R1W RAM with a two-entry prefetch, one push and one pop a cycle
module aln_rob_queue #(
    parameter type data_t = logic [7:0],
    parameter int unsigned Depth = 256,
    localparam int unsigned PointerWidth = $clog2(Depth),
    localparam int unsigned CountWidth = $clog2(Depth + 1)
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic                   push_i,
    input  data_t                  push_data_i,
    output logic                   out_valid_o,
    output data_t                  out_data_o,
    input  logic                   pop_i,
    output logic  [CountWidth-1:0] count_o
);

  logic [PointerWidth-1:0] write_pointer_q;
  logic [PointerWidth-1:0] read_pointer_q;
  logic [CountWidth-1:0] stored_q;
  logic [CountWidth-1:0] count_q;
  logic [1:0] ahead_count_q;
  data_t [1:0] ahead_q;
  logic arriving_q;
  data_t read_data;
  logic pop;
  logic bypass;
  logic read;
  logic [1:0] kept;

  assign pop = pop_i && ahead_count_q != '0;
  assign kept = ahead_count_q - 2'(pop);

  // Straight into the prefetch while nothing older is stored or arriving
  assign bypass = push_i && stored_q == '0 && !arriving_q && kept != 2'd2;
  assign read = stored_q != '0 && (3'(kept) + 3'(arriving_q) + 3'(bypass)) < 3'd2;

  aln_ram_1r1w #(
      .Depth (Depth),
      .data_t(data_t)
  ) u_ram (
      .clk_i    (clk_i),
      .wr_en_i  (push_i && !bypass),
      .wr_addr_i(write_pointer_q),
      .wr_data_i(push_data_i),
      .rd_en_i  (read),
      .rd_addr_i(read_pointer_q),
      .rd_data_o(read_data)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_pointer_q <= '0;
      read_pointer_q  <= '0;
      stored_q        <= '0;
      count_q         <= '0;
      ahead_count_q   <= '0;
      arriving_q      <= 1'b0;
    end else begin
      if (push_i && !bypass) begin
        write_pointer_q <= write_pointer_q + 1'b1;
      end
      if (read) begin
        read_pointer_q <= read_pointer_q + 1'b1;
      end
      stored_q <= stored_q + CountWidth'(push_i && !bypass) - CountWidth'(read);
      count_q <= count_q + CountWidth'(push_i) - CountWidth'(pop);
      ahead_count_q <= kept + 2'(arriving_q) + 2'(bypass);
      arriving_q <= read;
    end
  end

  // Prefetch entries, oldest first
  always_ff @(posedge clk_i) begin
    data_t [1:0] next;
    next = ahead_q;
    if (pop) begin
      next[0] = ahead_q[1];
    end
    if (arriving_q) begin
      next[kept[0]] = read_data;
    end
    if (bypass) begin
      next[kept[0]] = push_data_i;
    end
    ahead_q <= next;
  end

  assign out_valid_o = ahead_count_q != '0;
  assign out_data_o  = ahead_q[0];
  assign count_o     = count_q;

`ifndef SYNTHESIS
  // Lint reads disable iff as a synchronous use of the reset, which it is not
  /* verilator lint_off SYNCASYNCNET */
  depth_power_of_two :
  assert property (@(posedge clk_i) 2 ** PointerWidth == Depth)
  else $error("aln_rob_queue: depth %0d is not a power of two", Depth);

  no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_i |-> count_q < CountWidth'(Depth))
  else $error("aln_rob_queue: push while full");

  prefetch_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ahead_count_q <= 2'd2)
  else $error("aln_rob_queue: prefetch overfilled");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
