// Grant selection of the credit scheduler. A port is chosen in rotation
// among those whose bucket and the root bucket are not negative, the port's
// class by strict priority or class WFQ, and the source within that (port,
// class) row by WFQ over the row's tags, read together and reduced by a
// pipelined minimum. A port holds at most one pick in flight, and after a
// grant until its tag update has reached the class choice, so every choice
// sees the tokens and tags of the grants before it. While a flow holds the
// pipeline's pool claim, the selection steers to it: its port goes first and
// its row read has the claimant as the only candidate.
module aln_csched_grant
  import aln_pkg::*;
  import aln_csched_pkg::*;
(
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  aln_regs_t                      regs_i,
    input  logic          [   Sources-1:0] enable_i,
    input  logic          [   Sources-1:0] queue_room_i,
    input  bit_update_t                    bit_update_i,
    input  bit_update_t   [EntryLanes-1:0] entry_update_i,
    input  source_event_t                  column_clear_i,
    input  grant_t                         grant_i,
    input  grant_t        [EntryLanes-1:0] refund_i,
    input  grant_t                         tag_refund_i,
    input  claim_t                         claim_i,
    output logic                           pick_valid_o,
    input  logic                           pick_ready_i,
    output flow_t                          pick_flow_o
);

  localparam int unsigned Rows = RowsPerSource;
  localparam int unsigned Columns = Sources;
  localparam int unsigned ColumnBits = SourceBits;
  localparam int unsigned TagBits = 32;
  localparam int unsigned KeyBits = 24;
  localparam int unsigned KeyShift = 4;
  localparam int unsigned LockLimit = 64;

  typedef logic [TagBits-1:0] tag_t;
  typedef logic [KeyBits-1:0] key_t;
  typedef logic [Columns-1:0] row_bits_t;
  typedef logic [PortIndexBits-1:0] port_t;
  typedef logic [ClassBits-1:0] class_t;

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

  // Shapers
  logic [NumPorts-1:0] port_ok;
  logic root_ok;

  aln_csched_shaper u_shaper (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .regs_i   (regs_i),
      .grant_i  (grant_i),
      .refund_i (refund_i),
      .port_ok_o(port_ok),
      .root_ok_o(root_ok)
  );

  // Source tags
  logic tags_ready;
  logic read_valid_q;
  row_t read_row_q;
  tag_t [Columns-1:0] read_tags;
  tag_t read_time;
  row_bits_t read_taken;
  flow_t winner_flow;
  logic winner_busy;
  logic class_grant;
  row_t class_grant_row;
  tag_t class_grant_advance;
  logic class_refund;
  row_t class_refund_row;
  tag_t class_refund_advance;

  aln_csched_wfq_tags #(
      .TagBits(TagBits)
  ) u_tags (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .regs_i                (regs_i),
      .init_done_o           (tags_ready),
      .grant_i               (grant_i),
      .refund_i              (tag_refund_i),
      .read_valid_i          (read_valid_q),
      .read_row_i            (read_row_q),
      .read_tags_o           (read_tags),
      .read_time_o           (read_time),
      .read_taken_o          (read_taken),
      .check_flow_i          (winner_flow),
      .check_busy_o          (winner_busy),
      .class_grant_o         (class_grant),
      .class_grant_row_o     (class_grant_row),
      .class_grant_advance_o (class_grant_advance),
      .class_refund_o        (class_refund),
      .class_refund_row_o    (class_refund_row),
      .class_refund_advance_o(class_refund_advance)
  );

  // Eligibility bits, one row per (port, class)
  // A source whose credit queue is full is left out of every row, so its
  // refusals do not hold the rows where it leads.
  row_bits_t [Rows-1:0] eligible_q;
  row_bits_t open_sources;

  assign open_sources = enable_i & queue_room_i;
  logic [Rows-1:0] row_request_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_request_q <= '0;
    end else begin
      for (int row = 0; row < Rows; row++) begin
        row_request_q[row] <= tags_ready && |(eligible_q[row] & open_sources);
      end
    end
  end

  // Class choice
  logic   [NumPorts-1:0] choice_valid;
  class_t [NumPorts-1:0] choice_class;
  logic   [NumPorts-1:0] choice_updated;

  aln_csched_class #(
      .TagBits(TagBits)
  ) u_class (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .regs_i          (regs_i),
      .request_i       (row_request_q),
      .grant_i         (class_grant),
      .grant_row_i     (class_grant_row),
      .grant_advance_i (class_grant_advance),
      .refund_i        (class_refund),
      .refund_row_i    (class_refund_row),
      .refund_advance_i(class_refund_advance),
      .choice_valid_o  (choice_valid),
      .choice_class_o  (choice_class),
      .choice_updated_o(choice_updated)
  );

  // Claim steering
  // The claimant's port is chosen in every cycle it asks until the take locks
  // it. The repeat choices are dropped at the take, and a winner dropped at a
  // full pick register is followed by the next one a cycle later.
  logic steer_q;
  row_t steer_row_q;
  logic [NumPorts-1:0] steer_port_q;
  row_bits_t steer_source_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      steer_q <= 1'b0;
      steer_row_q <= '0;
      steer_port_q <= '0;
      steer_source_q <= '0;
    end else begin
      steer_q <= claim_i.valid && open_sources[claim_i.flow.source];
      steer_row_q <= claim_i.flow.row;
      steer_port_q <= NumPorts'(1) << claim_i.flow.row[RowBits-1:ClassBits];
      steer_source_q <= row_bits_t'(1) << claim_i.flow.source;
    end
  end

  // Port choice
  // A granted port stays locked until the class choice counts the grant. The
  // lock falls in that same cycle, so the port's first read sees the new tags.
  logic [NumPorts-1:0] locked_q;
  logic [NumPorts-1:0] settling_q;
  logic [NumPorts-1:0] settled;
  logic [NumPorts-1:0] port_free;
  logic [NumPorts-1:0] port_request;
  logic steer;
  logic [NumPorts-1:0] port_choice;
  logic port_found;
  // The index is enough, the one-hot form is left unread
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NumPorts-1:0] port_onehot;
  /* verilator lint_on UNUSEDSIGNAL */
  port_t port_index;

  assign settled = settling_q & choice_updated;
  assign port_free = ~locked_q | settled;
  assign port_request = choice_valid & port_ok & port_free & {NumPorts{root_ok}};
  assign steer = steer_q && |(port_request & steer_port_q);
  assign port_choice = steer ? steer_port_q : port_request;

  aln_rr_arb #(
      .NumReq(NumPorts)
  ) u_port_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (port_choice),
      .advance_i    (1'b1),
      .grant_valid_o(port_found),
      .grant_o      (port_onehot),
      .grant_index_o(port_index)
  );

  row_bits_t read_sources_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q   <= 1'b0;
      read_row_q     <= '0;
      read_sources_q <= '0;
    end else begin
      read_valid_q   <= port_found;
      read_row_q     <= steer ? steer_row_q : {port_index, choice_class[port_index]};
      read_sources_q <= steer ? steer_source_q : '1;
    end
  end

  // Row read and keys
  logic row_valid_q;
  row_t row_q;
  row_bits_t row_sources_q;
  logic key_valid_q;
  row_t key_row_q;
  row_bits_t key_candidate_q;
  key_t [Columns-1:0] key_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_valid_q <= 1'b0;
      row_q <= '0;
      row_sources_q <= '0;
      key_valid_q <= 1'b0;
      key_row_q <= '0;
      key_candidate_q <= '0;
      key_q <= '0;
    end else begin
      row_valid_q <= read_valid_q;
      row_q <= read_row_q;
      row_sources_q <= read_sources_q;
      key_valid_q <= row_valid_q;
      key_row_q <= row_q;
      key_candidate_q <= eligible_q[row_q] & open_sources & ~read_taken & row_sources_q;
      for (int column = 0; column < Columns; column++) begin
        key_q[column] <= key_of(read_tags[column], read_time);
      end
    end
  end

  // Source choice
  logic winner_valid;
  row_t winner_row;
  logic winner_found;
  logic [ColumnBits-1:0] winner_column;

  aln_csched_wfq_min #(
      .Width    (Columns),
      .KeyBits  (KeyBits),
      .payload_t(row_t)
  ) u_min (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .valid_i    (key_valid_q),
      .payload_i  (key_row_q),
      .candidate_i(key_candidate_q),
      .key_i      (key_q),
      .valid_o    (winner_valid),
      .payload_o  (winner_row),
      .found_o    (winner_found),
      .index_o    (winner_column)
  );

  assign winner_flow = '{source: source_t'(winner_column), row: winner_row};

  // Take
  // The keys are a few cycles old, so the winner is checked again here
  // against the lock and tokens of its port and any tag update in flight.
  port_t winner_port;
  logic winner_steered_off;
  logic take;
  logic pick_valid_q;
  flow_t pick_flow_q;
  logic [NumPorts-1:0] accepted_q;
  flow_t [NumPorts-1:0] lock_flow_q;
  logic [NumPorts-1:0][$clog2(LockLimit)-1:0] lock_age_q;
  port_t release_port;
  logic release_lock;
  logic release_grant;
  logic pick_accepted;
  port_t pick_port;

  // A pick of the claimant's port chosen before the steer began is another
  // flow's, and is dropped so that it cannot hold the port past the claim
  assign winner_port = winner_row[RowBits-1:ClassBits];
  assign winner_steered_off = steer_q && steer_port_q[winner_port] &&
      (winner_row != steer_row_q || !steer_source_q[winner_column]);
  assign take = winner_valid && winner_found && (!pick_valid_q || pick_ready_i) &&
      !locked_q[winner_port] && port_ok[winner_port] && root_ok && open_sources[winner_column] &&
      !winner_busy && !winner_steered_off;
  assign pick_accepted = pick_valid_q && pick_ready_i;
  assign pick_port = pick_flow_q.row[RowBits-1:ClassBits];
  assign release_port = bit_update_i.flow.row[RowBits-1:ClassBits];
  assign release_lock = bit_update_i.valid && locked_q[release_port] &&
      !settling_q[release_port] && lock_flow_q[release_port] == bit_update_i.flow;
  assign release_grant = release_lock && grant_i.valid && grant_i.flow == bit_update_i.flow;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pick_valid_q <= 1'b0;
      pick_flow_q <= '0;
      locked_q <= '0;
      settling_q <= '0;
      accepted_q <= '0;
      lock_flow_q <= '0;
      lock_age_q <= '0;
    end else begin
      if (take) begin
        pick_valid_q <= 1'b1;
        pick_flow_q  <= winner_flow;
      end else if (pick_ready_i) begin
        pick_valid_q <= 1'b0;
      end

      // A lock left by a lost decision or class update is freed after a
      // while, which the assertion below reports
      for (int port = 0; port < NumPorts; port++) begin
        if (locked_q[port] && accepted_q[port]) lock_age_q[port] <= lock_age_q[port] + 1'b1;
        if (locked_q[port] && accepted_q[port] && lock_age_q[port] == '1) begin
          locked_q[port]   <= 1'b0;
          settling_q[port] <= 1'b0;
        end
        if (settled[port]) begin
          locked_q[port]   <= 1'b0;
          settling_q[port] <= 1'b0;
        end
      end
      if (pick_accepted) accepted_q[pick_port] <= 1'b1;
      if (release_grant) settling_q[release_port] <= 1'b1;
      else if (release_lock) locked_q[release_port] <= 1'b0;
      if (take) begin
        locked_q[winner_port] <= 1'b1;
        accepted_q[winner_port] <= 1'b0;
        lock_flow_q[winner_port] <= winner_flow;
        lock_age_q[winner_port] <= '0;
      end
    end
  end

  assign pick_valid_o = pick_valid_q;
  assign pick_flow_o  = pick_flow_q;

  // Eligibility updates
  // A pick clears its bit and wins over any other update of that cycle,
  // because its own decision sets the bit again if the flow still wants.
  row_bits_t [Rows-1:0] eligible_next;

  always_comb begin
    eligible_next = eligible_q;
    if (bit_update_i.valid) begin
      eligible_next[bit_update_i.flow.row][bit_update_i.flow.source] = bit_update_i.eligible;
    end
    for (int lane = 0; lane < EntryLanes; lane++) begin
      if (entry_update_i[lane].valid) begin
        eligible_next[entry_update_i[lane].flow.row][entry_update_i[lane].flow.source] =
            entry_update_i[lane].eligible;
      end
    end
    if (column_clear_i.valid) begin
      for (int row = 0; row < Rows; row++) begin
        eligible_next[row][column_clear_i.source] = 1'b0;
      end
    end
    if (take) begin
      eligible_next[winner_row][winner_column] = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      eligible_q <= '0;
    end else begin
      eligible_q <= eligible_next;
    end
  end

`ifndef SYNTHESIS
  // Lint reads disable iff as a synchronous use of the reset, which it is not
  /* verilator lint_off SYNCASYNCNET */
  pick_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pick_valid_o && !pick_ready_i |=> pick_valid_o && $stable(
      pick_flow_o
  ))
  else $error("aln_csched_grant: pick changed before it was taken");

  one_pick_per_port :
  assert property (@(posedge clk_i) disable iff (!rst_ni) take |-> !locked_q[winner_port])
  else $error("aln_csched_grant: second pick of a port in flight");

  logic [NumPorts-1:0] lock_expiring;
  for (genvar port = 0; port < NumPorts; port++) begin : g_lock_expiring
    assign lock_expiring[port] = locked_q[port] && accepted_q[port] && lock_age_q[port] == '1;
  end

  lock_released_by_decision :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lock_expiring == '0)
  else $error("aln_csched_grant: a pick got no decision, or its grant no class update");

  class_update_of_settling_port :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (choice_updated & ~settling_q) == '0)
  else $error("aln_csched_grant: class update of a grant that holds no lock");

  steered_port_requests :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      steer |-> port_found && port_index == steer_row_q[RowBits-1:ClassBits])
  else $error("aln_csched_grant: steer to a claimant whose port does not take part");

  steered_read_single :
  assert property (@(posedge clk_i) disable iff (!rst_ni) row_valid_q |-> $onehot(
      row_sources_q
  ) || row_sources_q == '1)
  else $error("aln_csched_grant: steered read with more than the claimant");

  pick_of_enabled_source :
  assert property (@(posedge clk_i) disable iff (!rst_ni) take |-> enable_i[winner_flow.source])
  else $error("aln_csched_grant: pick of a source without a session");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
