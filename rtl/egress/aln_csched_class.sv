// Class choice of every port. A strict class with a request wins, the highest
// class first, and otherwise the non-strict classes share the port by
// start-time fair queueing on class tags against the port's virtual time.
// A grant and a refund of two different rows can arrive in one cycle, and a
// sweep pulls tags left far behind up to the virtual time so they never wrap.
// Each grant is marked through the key and minimum stages, so the selection
// knows the first choice of the port that counts it. The part of a refund
// that would take a tag below the virtual time is kept in the class's carry
// and taken off its next grant.
module aln_csched_class
  import aln_pkg::*;
  import aln_csched_pkg::*;
#(
    parameter int unsigned TagBits = 32
) (
    input  logic                                         clk_i,
    input  logic                                         rst_ni,
    // Only the strict masks are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  aln_regs_t                                    regs_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic      [RowsPerSource-1:0]                request_i,
    input  logic                                         grant_i,
    input  row_t                                         grant_row_i,
    input  logic      [      TagBits-1:0]                grant_advance_i,
    input  logic                                         refund_i,
    input  row_t                                         refund_row_i,
    input  logic      [      TagBits-1:0]                refund_advance_i,
    output logic      [     NumPorts-1:0]                choice_valid_o,
    output logic      [     NumPorts-1:0][ClassBits-1:0] choice_class_o,
    output logic      [     NumPorts-1:0]                choice_updated_o
);

  localparam int unsigned Rows = RowsPerSource;
  localparam int unsigned KeyBits = 24;
  localparam int unsigned KeyShift = 4;
  localparam int unsigned CarryBits = 28;

  typedef logic [TagBits-1:0] tag_t;
  typedef logic [KeyBits-1:0] key_t;
  typedef logic [CarryBits-1:0] carry_t;
  typedef logic [NumClasses-1:0] class_bits_t;
  typedef logic [PortIndexBits-1:0] port_t;
  typedef logic [ClassBits-1:0] class_t;

  typedef struct packed {
    logic        updated;
    class_bits_t strict_request;
  } choice_payload_t;

  function automatic logic ahead(tag_t tag, tag_t time_value);
    tag_t difference;
    difference = tag - time_value;
    return !difference[TagBits-1];
  endfunction

  // Keys drop the sixteenth-byte bits and saturate at 2^28 units, one grant
  // of 16 MB at weight 1, which keeps the compares of the minimum at 24 bits.
  // A tag behind the virtual time counts as level with it.
  function automatic key_t key_of(tag_t tag, tag_t time_value);
    tag_t difference;
    difference = tag - time_value;
    if (difference[TagBits-1]) return '0;
    if (difference[TagBits-2:KeyShift+KeyBits] != '0) return '1;
    return key_t'(difference >> KeyShift);
  endfunction

  tag_t [Rows-1:0] tag_q;
  carry_t [Rows-1:0] carry_q;
  tag_t [NumPorts-1:0] time_q;
  logic [Rows-1:0] strict;

  for (genvar row = 0; row < Rows; row++) begin : g_strict
    assign strict[row] = regs_i.class_strict[row/NumClasses][row%NumClasses];
  end

  // Tag updates and sweep
  port_t grant_port;
  tag_t  grant_tag;
  tag_t  grant_time;
  tag_t  grant_start;
  logic  grant_ahead;
  tag_t  grant_from_tag;
  tag_t  grant_from_time;
  logic  refund_ahead;
  port_t refund_port;
  tag_t  refund_rest;
  tag_t  refund_time;
  row_t  sweep_row_q;
  port_t sweep_port;
  logic  sweep_hit;

  assign grant_port = grant_row_i[RowBits-1:ClassBits];
  assign grant_tag = tag_q[grant_row_i];
  assign grant_time = time_q[grant_port];
  assign grant_ahead = ahead(grant_tag, grant_time);
  assign grant_start = grant_ahead ? grant_tag : grant_time;
  assign refund_port = refund_row_i[RowBits-1:ClassBits];
  assign refund_time = time_q[refund_port];
  assign sweep_port = sweep_row_q[RowBits-1:ClassBits];
  assign sweep_hit = (grant_i && grant_row_i == sweep_row_q) ||
      (refund_i && refund_row_i == sweep_row_q);

  // Carries
  carry_t grant_carry;
  tag_t   grant_carry_left;
  logic   grant_carry_covers;
  tag_t   refund_tag;
  logic   refund_tag_ahead;
  tag_t   refund_time_advance;
  carry_t refund_carry;
  carry_t refund_carry_sum;

  assign grant_carry = carry_q[grant_row_i];
  assign grant_carry_left = tag_t'(grant_carry) - grant_advance_i;
  assign grant_carry_covers = !grant_carry_left[TagBits-1];
  assign grant_from_tag = grant_tag + grant_advance_i - tag_t'(grant_carry);
  assign grant_from_time = grant_time + grant_advance_i - tag_t'(grant_carry);
  assign refund_tag = tag_q[refund_row_i];
  assign refund_rest = refund_tag - refund_advance_i;
  assign refund_ahead = ahead(refund_tag - refund_advance_i, refund_time);
  assign refund_tag_ahead = ahead(refund_tag, refund_time);
  assign refund_carry = carry_q[refund_row_i];
  assign refund_time_advance = refund_time + refund_advance_i;

  // The part below the virtual time, all of it when the tag is behind. The
  // time and advance are added beside the row mux, so one add of three terms
  // follows it. A class carry stays below A(POOL_BYTES, w) < 2^28, and the
  // sum is cut to 28 bits without saturation, which could only lose carry.
  assign refund_carry_sum = refund_tag_ahead ?
      carry_t'(tag_t'(refund_carry) + refund_time_advance - refund_tag) :
      carry_t'(tag_t'(refund_carry) + refund_advance_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_q <= '0;
      carry_q <= '0;
      time_q <= '0;
      sweep_row_q <= '0;
    end else begin
      sweep_row_q <= sweep_row_q + 1'b1;
      if (!sweep_hit && !ahead(tag_q[sweep_row_q], time_q[sweep_port])) begin
        tag_q[sweep_row_q] <= time_q[sweep_port];
      end
      if (refund_i && !strict[refund_row_i]) begin
        tag_q[refund_row_i]   <= refund_ahead ? refund_rest : refund_time;
        carry_q[refund_row_i] <= refund_ahead ? refund_carry : refund_carry_sum;
      end
      if (grant_i && !strict[grant_row_i]) begin
        if (grant_carry_covers) begin
          tag_q[grant_row_i]   <= grant_start;
          carry_q[grant_row_i] <= carry_t'(grant_carry_left);
        end else begin
          tag_q[grant_row_i]   <= grant_ahead ? grant_from_tag : grant_from_time;
          carry_q[grant_row_i] <= '0;
        end
        time_q[grant_port] <= grant_start;
      end
    end
  end

  // Grant marks
  // Every grant is marked, strict or not, because its source tags were
  // written by the time the mark leaves with the choice.
  logic [NumPorts-1:0] applied_q;
  logic [NumPorts-1:0] updated_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      applied_q <= '0;
      updated_q <= '0;
    end else begin
      applied_q <= '0;
      if (grant_i) applied_q[grant_port] <= 1'b1;
      updated_q <= applied_q;
    end
  end

  // Keys
  logic [NumPorts-1:0][NumClasses-1:0][KeyBits-1:0] key_q;
  class_bits_t [NumPorts-1:0] candidate_q;
  class_bits_t [NumPorts-1:0] strict_request_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      key_q <= '0;
      candidate_q <= '0;
      strict_request_q <= '0;
    end else begin
      for (int port = 0; port < NumPorts; port++) begin
        for (int tclass = 0; tclass < NumClasses; tclass++) begin
          key_q[port][tclass] <= key_of(tag_q[port*NumClasses+tclass], time_q[port]);
          candidate_q[port][tclass] <= request_i[port*NumClasses+tclass] &&
              !strict[port*NumClasses+tclass];
          strict_request_q[port][tclass] <= request_i[port*NumClasses+tclass] &&
              strict[port*NumClasses+tclass];
        end
      end
    end
  end

  // Choice per port
  for (genvar port = 0; port < NumPorts; port++) begin : g_port
    logic wfq_found;
    class_t wfq_class;
    choice_payload_t payload;
    class_bits_t strict_request;
    class_t strict_class;
    // The valid of the minimum pipeline is not needed, the choice is made
    // every cycle
    /* verilator lint_off UNUSEDSIGNAL */
    logic wfq_valid;
    /* verilator lint_on UNUSEDSIGNAL */

    aln_csched_wfq_min #(
        .Width    (NumClasses),
        .KeyBits  (KeyBits),
        .payload_t(choice_payload_t)
    ) u_min (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .valid_i    (1'b1),
        .payload_i  ('{updated: updated_q[port], strict_request: strict_request_q[port]}),
        .candidate_i(candidate_q[port]),
        .key_i      (key_q[port]),
        .valid_o    (wfq_valid),
        .payload_o  (payload),
        .found_o    (wfq_found),
        .index_o    (wfq_class)
    );

    assign strict_request = payload.strict_request;

    always_comb begin
      strict_class = '0;
      for (int tclass = 0; tclass < NumClasses; tclass++) begin
        if (strict_request[tclass]) strict_class = class_t'(tclass);
      end
    end

    assign choice_valid_o[port]   = |strict_request || wfq_found;
    assign choice_class_o[port]   = (|strict_request) ? strict_class : wfq_class;
    assign choice_updated_o[port] = payload.updated;
  end

`ifndef SYNTHESIS
  // Lint reads disable iff as a synchronous use of the reset, which it is not
  /* verilator lint_off SYNCASYNCNET */
  updates_apart :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      grant_i && refund_i |-> grant_row_i != refund_row_i)
  else $error("aln_csched_class: grant and refund of one class in one cycle");

  grant_charge_not_negative :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      grant_i && !strict[grant_row_i] && !grant_carry_covers |->
      ahead(
      grant_ahead ? grant_from_tag : grant_from_time, grant_start
  ))
  else $error("aln_csched_class: grant took the tag below its start");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule

