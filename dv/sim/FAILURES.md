# Top-level failures

Cases where the design disagrees with the interface specification or misses a
target, as found by aln_sim. Each case gives the stimulus, what is expected
and what the design does. Every run below was built on commit cde789b with
the uncommitted edits of the shared tree at build time. On that tree the
241-byte run (100% goodput both ways, no resend request), the VOQ-state drop
run, the kill series, every other interrupt run and both 200,000-cycle
target runs pass, and no run shows a Nak on a clean link.

## Capture detail word of the reorder timeout reads zero

- Stimulus: `sim_irq_reorder_timeout` (`--seed 3106 --load 0.2 --src-cards
  1-4 --cycles 22000 --lose-data 1@12000:2 --lose-data 1@17000:3 --reg
  REORDER_TIMEOUT=2048 --check-irq CONTEXT_TIMEOUT:1:lost --irq-clear-at
  16000`).
- Expected: each capture at the context of its lost cell, with E before and
  E after in the detail word (Detail words), 37 and 65 for the first.
- Seen: index, kinds (timeout and packet lost), irq_o, the clear and both
  rounds are right, and PACKETS_LOST and TIMEOUTS count one loss in each
  context, but the detail reads zero. The specification lists this detail
  under Not built yet.

## Error burst: recovery and the missing retrain at the fabric end

- Stimulus: one link corrupts a fifth of its units both ways for 3,000
  cycles at 95% load (`aln_sim --seed 2108 --load 0.95 --cell-err 1e-4
  --require-kill-recovery 1275 --error-burst 15@20000:3000:0.2 --reg
  ERR_THRESHOLD=16 --expect-retrain 15 --cycles 34000`, test
  `sim_link_err_burst`).
- Expected: every context delivers in order again within 1,275 cycles, with
  the start of the burst as the disruption (Fabric and test conditions). Our
  end counts 16 errors and retrains (Error-rate retrain), and the fabric end
  receives a training word with `fresh` = 0 while UP and joins the retrain
  (Retrain).
- Seen: packet 1119 of context 62.5, ordered at 20,713, is delivered at
  22,159, so the burst is charged 1,446 cycles. Its cell waited on link 15
  toward us through replays, and the fabric end of link 15 failed at 20,305,
  21,499, 22,788 and 22,893. Our end counts RETRAINS_ERROR_RATE 1,
  FAILURES 3 and ALIGNMENT_LOSSES 1 on link 15, but the fabric end never
  enters a retrain. Note that the specification lets a cell stay on a link
  for up to 8 x `REPLAY_TIMEOUT` + 128 cycles (Cell age limit), which is
  above 1,275, so the requirements' target covers a kill and this run
  applies it to an error burst by choice.
