# Top-level failures

Cases where the design disagrees with the interface specification or misses a
target, as found by aln_sim on the current tree. Each case gives the stimulus,
what is expected and what the design does. No run of the current tree shows a
Nak on a clean link any more, so the receive overruns of earlier builds are
gone from this list.

## 241-byte packets from every peer do not drain

- Stimulus: 241-byte packets at 95% in both directions, every peer sending
  (`aln_sim --seed 606 --load 0.95 --pkt-min 241 --pkt-max 241 --cycles
  30000 --require-goodput 0.995`, test `sim_241_95`).
- Expected: goodput of at least 99.5% in both directions, and a drain within
  30,000 cycles. The VOQ-state cells of 63 sources are taken at their
  worst-case rate (Egress, Control cells), so none is dropped and no credit
  cell asks for a resend.
- Seen: the goodput target is now met (ingress 100%, egress 99.513% of
  772 Gb/s), but our credit cells carry 99 resend requests and 12 packets of
  peer 14 are still waiting for credit at their source when the drain limit
  ends the run. Their source sent them only in the last cycles of the drain.

## Dropped VOQ-state cells leave stale state at the destination

- Stimulus: every third VOQ-state cell dropped in the fabric from cycle
  16,000, 40 in all, four peers sending (`aln_sim --seed 2111 --load 0.5
  --src-cards 1-4 --drop-cells voq-state@16000:40:3 --reg VOQ_REFRESH_STEP=1
  --cycles 40000`, test `sim_drop_voq_state`).
- Expected: the refresh sweep and the audit repair the lost entries, and the
  drained run ends with every destination's last entry of each of our VOQs
  empty and balanced (Credit, Credit invariant).
- Seen: 20 of our VOQs end with level 1 and a received count above the
  dequeued and returned bytes at their destination (for example VOQ 0/6/5:
  2,048 bytes received, 1,552 dequeued, nothing returned), so the credit
  invariant fails. The run ends before one refresh sweep at the default
  ``VOQ_REFRESH_STEP`` can pass, and whether a later sweep repairs them is not
  checked.

## Capture detail words read zero

- Stimulus: `sim_irq_malformed_length` (`--malformed length@13000:2
  --malformed length@17000:3 --check-irq LINK_MALFORMED:0 --irq-clear-at
  15000`), `sim_irq_malformed_dest`, `sim_irq_malformed_type`,
  `sim_irq_link_kill`, `sim_irq_damping` and `sim_irq_reorder_timeout`, each
  with four peers at 20% load (dv/sim_irq/tests.mk).
- Expected: the detail word of each capture in the format of Detail words
  (Error capture and interrupts), for example the HDR word 0x0856_4110 for
  the first malformed cell, cause 1 and state 3 for an alignment loss in UP,
  penalty 2,000 for the damping suppression, and E before 37 and E after 65
  for the first reorder timeout.
- Seen: every one of these captures reads a detail of zero. Status, capture
  index and kinds, irq_o and the clears are right. The specification lists
  these details under Not built yet. The reorder buffer classes, whose
  details are built, pass (`sim_irq_ecc_buffer`,
  `sim_irq_ecc_buffer_corrected`).

## The fabric end does not join the error-rate retrain

- Stimulus: one link corrupts a fifth of its units both ways for 3,000
  cycles at 95% load (`aln_sim --seed 2108 --load 0.95 --cell-err 1e-4
  --require-kill-recovery 1275 --error-burst 15@20000:3000:0.2 --reg
  ERR_THRESHOLD=16 --expect-retrain 15 --cycles 34000`, test
  `sim_link_err_burst`).
- Expected: our end counts 16 errors and retrains (Error-rate retrain), the
  fabric end receives a training word with ``fresh`` = 0 while UP and joins
  the retrain (Retrain).
- Seen: our end counts RETRAINS_ERROR_RATE 1, FAILURES 2 and
  ALIGNMENT_LOSSES 1 on link 15, but the fabric end never enters a retrain. It fails twice, the last time on
  alignment loss, so no alignment word reached it for 320 cycles. Whether
  the corrupted words explain that or our end stops sending alignment words
  in RETRAIN is not analysed yet.
