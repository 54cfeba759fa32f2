# Top-level failures

Cases where the design disagrees with the interface specification or misses a
target, as found by aln_sim. Each case gives the stimulus, what is expected
and what the design does. The runs below were built on commit b1a5b1f and
compared with the same harness on 12e01c8, the tree before the registered
merge admission of the reorder unit. On 12e01c8 every top-level run passes,
both 200,000-cycle target runs included.

## Error burst: recovery after the registered merge admission

- Stimulus: one link corrupts a fifth of its units both ways for 3,000
  cycles at 95% load (`aln_sim --name sim_link_err_burst --load 0.95
  --cell-err 1e-4 --require-kill-recovery 1275 --seed 2108 --error-burst
  15@20000:3000:0.2 --reg ERR_THRESHOLD=16 --expect-retrain 15 --cycles
  34000`, test `sim_link_err_burst`).
- Expected: every context delivers in order again within 1,275 cycles of the
  start of the burst (Fabric and test conditions). On 12e01c8 the longest
  wait is 647 cycles.
- Seen: packet 1093 of context 49.1, ordered at 20,446, is delivered at
  22,292, so the burst is charged 1,846 cycles. The fabric end of link 15
  retrains at 21,189 and fails at 21,742 and 22,202, where it failed at
  20,305, retrained at 20,630 and failed at 20,786 and 21,196 before. Nothing
  is lost or duplicated and no clean link sees a Nak.

## Kill recovery closer to its target

- Stimulus: `make sim-target-kill`. The first 24,000 cycles show the same
  figure (`--seed 3 --load 0.95 --cell-err 1e-4 --kill-link 7@20000 --cycles
  200000 --watchdog 24000`, read the recovery line after the watchdog).
- Expected: every context delivers in order again within 1,275 cycles of the
  kill. On 12e01c8 the longest wait is 863 cycles.
- Seen: 1,232 cycles, still within the target. Packet 1101 of the loopback
  context 5.4, ordered at 20,236, is delivered at 21,468. Its cells could
  have gone onto link 7 before our end failed it. Goodput stays at 100.000%
  both ways.
