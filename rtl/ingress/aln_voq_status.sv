// Card gates and event registers of the VOQ unit. A card is open for
// commands while it is reachable and its session is adopted, and a restarted
// credit row or a resend rebases the card's VOQs. The events and detail words
// of the submodules are registered here on their way to the CSRs.
module aln_voq_status
  import aln_pkg::*;
  import aln_voq_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Card gates
    input logic [NumCards-1:0] reachable_i,
    input logic [NumCards-1:0] adopted_i,
    output logic [NumCards-1:0] card_open_o,
    input logic row_valid_i,
    input logic row_restart_i,
    input logic resend_i,
    output logic adopt_valid_o,
    output logic rebase_valid_o,

    // Events of the submodules
    input logic dequeue_valid_i,
    input logic dequeue_ready_i,
    input logic credit_added_i,
    input aln_bytes_t credit_added_bytes_i,
    input logic returned_i,
    input aln_bytes_t returned_bytes_i,
    input logic mismatch_i,
    input logic no_command_i,
    input aln_voq_id_t tm_voq_i,
    input logic credit_stale_i,
    input aln_voq_index_t credit_stale_voq_i,
    input aln_session_t [NumCards-1:0] session_i,
    input logic adopted_event_i,
    input logic refused_event_i,
    input aln_credit_detail_t refused_detail_i,

    output aln_voq_events_t events_o,
    output aln_voq_detail_t detail_o
);

  // Card gates
  assign card_open_o = reachable_i & adopted_i;
  assign adopt_valid_o = row_valid_i && row_restart_i;
  assign rebase_valid_o = row_valid_i && row_restart_i || resend_i;

  // Events and their details
  // A refused session and a stale entry in one cycle capture the refusal.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      events_o <= '0;
      detail_o <= '0;
    end else begin
      detail_o.tm <= '{voq: tm_voq_i, default: '0};
      if (refused_event_i) begin
        detail_o.credit <= refused_detail_i;
      end else begin
        detail_o.credit <= '{
            card: aln_card_t'(voq_card(credit_stale_voq_i)),
            session: session_i[voq_card(credit_stale_voq_i)],
            voq: voq_id(credit_stale_voq_i),
            default: '0
        };
      end
      events_o <= '{
          dequeue_command: dequeue_valid_i && dequeue_ready_i,
          credit_entry: credit_added_i,
          credit_bytes: credit_added_bytes_i,
          credit_returned: returned_i,
          returned_bytes: returned_i ? returned_bytes_i : '0,
          tm_count_mismatch: mismatch_i,
          tm_no_command: no_command_i,
          credit_stale: credit_stale_i,
          session_adopted: adopted_event_i,
          session_refused: refused_event_i
      };
    end
  end

endmodule
