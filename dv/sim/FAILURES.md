# Top-level failures

Cases where the design disagrees with the interface specification or misses a
target, as found by aln_sim. Each case gives the stimulus, what is expected
and what the design does, and the commit it was seen on. The error-burst
runs and the VOQ that waited for the refresh sweep pass since the hold limit
and copies and the VOQ-state entry on new credit, so their cases are gone.
The weighted-share misses of `make sim-sweep-share` on seeds 9501, 9503,
9504 and 9507 (worst 4.53%, a weight-1 source one 2,048-byte grant off)
came from counting bytes inside the window, and the sweep passes on all
8 seeds since the share is taken from delivery rates (`README.rst`,
Measures). The kill target on seed 9407 (1,388 cycles on the RTL of
25ebbdb, before the hold limit) gives 853 cycles on ced41ad, and
`make sim-sweep-target-kill` passes on all 8 seeds (worst 1,201 cycles,
seed 9405). The links that trained during initialization, the word
counters and the class shares of a port (`sim_reset_edge`,
`sim_link_words`, `sim_wfq_class`, all seen on bdfce67) pass since links
are held in DOWN until initialization is done, the counters count every
word, and a granted port waits for its class keys. Copied cells that went back
out on the link they were copied from while another link reached their
destination (`sim_copy_other_link` at cycle 2,608 and `sim_copy_after_nak`
at 18,787, both on the reduced build at b4a66c2) pass since every copied
cell carries its link through the spray. The runs whose grants stopped for
good behind a pool claim (`sim_pool_claim` from cycle 9,470 on the full
build, `sim_pool_claim_small` from about 28,500 and `sim_pool_claim_large`
from about 12,100 on the reduced build, all at f5d32c6) pass since the
selection steers to the flow that holds the claim.

## Egress release after a stall

- Stimulus: the runs above, `sim_link_kill_series`, and the kill of link 7
  at cycle 20,000 under the conditions of `make sim-target-kill` (seed 3 and
  the 16 seeds of `make sim-sweep-kill`).
- Expected: every context delivers in order again within 1,275 cycles of a
  disruption (Fabric and test conditions). The specification lets packets of
  different contexts leave in any order (Reassembly) and states no bound on
  how long a whole packet waits for its release.
- Seen: from the arrival of the waiting cell at our receiver to the last
  beat of its packet takes 733 cycles on 2108, 428 on 2203, 544 on 2206, 706
  on `sim_link_kill_series` (seed 2109), 441 on the seed-3 kill, and 573 on
  the worst kill seed (9102, 1,154 cycles in all), 399 on 2204, and the egress stream
  carries a beat in every one of those cycles. At 95% load the stream is
  busy in about nine cycles of ten, so a packet that completes after a stall
  queues behind the release of the packets that built up meanwhile. This is
  the largest single term of every charge above 1,000 cycles, and a recovery
  budget that counts only the packet's own release (a few tens of cycles)
  misses it.

A VOQ whose first decision was in flight when its card was adopted got no
VOQ-state entry on seed 2202 (`sim_err_burst_2202`); fixed in fd7ed96, where
the adoption also marks the card's VOQs whose decisions are in flight.

A VOQ of `sim_unreported_voq_3114` (23/13/7) and one of seed kill-15 of
`make sim-sweep-kill` (30/12/5, seed 9115) got no VOQ-state entry until
the refresh sweep. In both runs the VOQ's first depth report was written in
the cycle in which its card's first session was adopted (cycles 8,686 and
9,494). The adoption's row write into the bank's dirty bitmap was built from
the old bits and overwrote the report's mark, and a resend request's row
write could do the same. The lane marks now win over that row write, so
seed 3114 drains and kill-15 passes with a recovery of 604 cycles.

## Small packets

- Stimulus: `make test-sim_size_N` and `make -k sim-sweep-sizes` for N = 64,
  65, 127, 128, 240, 241, 256 and 257 (packets of N bytes only, every peer
  toward us and us toward every peer at 95% of the lesser of 800 Gb/s and
  one packet a beat, 1e-4 cell errors, 30,000 cycles, on the test's seed
  (30 followed by N, as 3064 and 30127) and on 9601 to 9603).
- Expected: goodput and throughput of at least 99.5% both ways, no control
  cell dropped, every VOQ-state and credit cell accounted for, the run
  drained (Fabric and test conditions, VOQ-state entries).
- Seen on the RTL of 07b2044 (`make coverage`, the test's own seed only):
  throughput toward the fabric 78.8% to 81.9% at 64 to 256 bytes and from
  it 69.8% to 78.1%. At 257 bytes (offered 415.1 Gb/s, the streams' limit
  for two beats) both directions pass. Goodput is 100% on every run only
  because the drain delivers the backlog, which grows from the start of the
  window (cycle 13,400). No control cell was dropped inside the window.
  What limits these sizes is not established. The figures of each size are
  in the README and in `dv/tests/known_issues.txt`.

## Copies dropped by a fabric element (found by reading, not run)

- Case: a fabric element's link to us copies its waiting cells while the
  element's other link to us is not UP, so the copies are dropped (Fabric
  and test conditions), and the copying link fails afterwards.
- Expected: one link failure loses nothing in either direction.
- Read: the copy set the mark, so the rescue takes only the cells after it
  (Rescue, Hold limit and copies), and the dropped copies are in neither
  path. The fabric model follows the text, so such a run would report the
  cells as lost. No test has both links of one element out at once.
