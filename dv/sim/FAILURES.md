# Top-level failures

Cases where the design disagrees with the interface specification or misses a
target, as found by aln_sim. Each case gives the stimulus, what is expected
and what the design does. The runs below were built on commit fd7ed96.

## Error burst on other seeds

- Stimulus: the scenario of `sim_link_err_burst` (one link corrupts a fifth
  of its units both ways for 3,000 cycles from cycle 20,000 at 95% load,
  `ERR_THRESHOLD` = 16) on seeds 2108, 2203, 2204 and 2206, tests
  `sim_link_err_burst`, `sim_link_err_burst_2203`, `_2204` and `_2206`.
- Expected: every context delivers in order again within 1,275 cycles of the
  start of the burst (Fabric and test conditions), and the fabric end of
  link 15 joins our error-rate retrain.
- Seen: on 2108 link 15 retrains at the fabric end at 21,203 and fails at
  21,506, and the longest wait is 1,900 cycles (647 before the VOQ adoption
  fix of fd7ed96, which changed no link logic). On 2203 link 15 retrains at 21,137 and fails at 21,873 and 22,614, and
  the longest wait is 1,949 cycles. On 2206 the fabric end fails at 21,149 and
  21,924 without joining a retrain, and the longest wait is 1,541 cycles. On
  2204 the fabric end fails at 20,326 and 21,002 without joining a retrain,
  and the longest wait, 885 cycles, meets the bound. Nothing is lost or
  duplicated and no clean link sees a Nak. Seed 2205 passed with 1,030
  cycles at 12e01c8, so the recovery of a burst depends on when in the burst
  the link retrains or fails.

A VOQ whose first decision was in flight when its card was adopted got no
VOQ-state entry on seed 2202 (`sim_err_burst_2202`); fixed in fd7ed96, where
the adoption also marks the card's VOQs whose decisions are in flight.
