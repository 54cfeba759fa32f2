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
seed 9405).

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

## VOQ without a VOQ-state entry on seed 3114

- Stimulus: `make test-sim_unreported_voq_3114` (seed 3114, our traffic at
  20% load in packets of 64 to 256 bytes toward every card, four peers
  sending toward us, traffic until cycle 22,000).
- Expected: a VOQ whose depth report the block has taken is reported to its
  destination in a VOQ-state entry, is granted and issues its command, so
  the run drains (Source side, VOQ-state cells).
- Seen: our TM reports VOQ 23/13/7 with 228 bytes at cycle 8,685 and the
  block takes the report. `--trace-voq 23,13,7` shows no VOQ-state entry
  for that VOQ at card 23 up to cycle 26,000, no grant and no command, and
  its one packet is the only one left when the drain ends. Every other
  packet is delivered within 4,000 cycles of the end of traffic. The same
  packet was still held at cycle 52,000 in a run with the 30,000-cycle
  drain. The cause is not yet found. The case resembles the VOQ whose
  decision was in flight at its card's adoption, fixed earlier, since
  traffic starts while the destinations open their sessions.

## Small packets

- Stimulus: `make test-sim_size_N` and `make -k sim-sweep-sizes` for N = 64,
  65, 127, 128, 240, 241, 256 and 257 (packets of N bytes only, every peer
  toward us and us toward every peer at 95% of the lesser of 800 Gb/s and
  one packet a beat, 1e-4 cell errors, 30,000 cycles, on the test's seed
  (30 followed by N, as 3064 and 30127) and on 9601 to 9603).
- Expected: goodput and throughput of at least 99.5% both ways, no control
  cell dropped, every VOQ-state and credit cell accounted for, the run
  drained (Fabric and test conditions, VOQ-state entries).
- Seen on the RTL of ced41ad: throughput toward the fabric 69% to 71% at 64
  to 128 bytes, 62% to 64% at 240 to 256 bytes and 78.5% at 257 bytes
  (offered 415.1 Gb/s, the streams' limit for two beats). From the fabric
  69% to 78% up to 256 bytes, and 99.6% to 100.1% at 257 bytes, which
  passes. Goodput is 100% on every run only because the drain delivers the
  backlog. The backlog grows from the start of the window (cycle 13,400).
  Commands trail their credit by 6,000 to 8,000 cycles, because the VOQ
  unit decides one changed VOQ a cycle against two to three table writes a
  packet. Seeds 3064 and 30128 also dropped 3 and 2 VOQ-state cells at the
  credit scheduler's input (`BLOCK_STATE_DROPPED`), which the specification
  allows only for longer excesses than a steady load (Destination side).
  The worst figure of each size is in the README and in
  `dv/tests/known_issues.txt`.

## Copies dropped by a fabric element (found by reading, not run)

- Case: a fabric element's link to us copies its waiting cells while the
  element's other link to us is not UP, so the copies are dropped (Fabric
  and test conditions), and the copying link fails afterwards.
- Expected: one link failure loses nothing in either direction.
- Read: the copy set the mark, so the rescue takes only the cells after it
  (Rescue, Hold limit and copies), and the dropped copies are in neither
  path. The fabric model follows the text, so such a run would report the
  cells as lost. No test has both links of one element out at once.

## Links train and take cells during initialization

- Stimulus: `make test-sim_reset_edge` (seed 5101, 30% load both ways from
  every peer, `rst_ni` low for the one edge of cycle 10,037). Every other
  run shows the same at power-on.
- Expected: from the assertion of `rst_ni` until every sweep is done no
  port takes a transfer (Reset and initialization). The receiver takes
  cells only in UP (Link states), so in that time a link may send idle,
  alignment and fresh `LmTrain` words only.
- Seen on the RTL of bdfce67: at power-on link 0 sends an `LmTrainAck` at
  cycle 58 and an `LmConfirm` at cycle 250, and link 21 acknowledges a cell
  at cycle 476, while initialization runs until cycle 8,201. After the
  reset of cycle 10,037 the assertion `pool_is_sum_of_shares` of
  `aln_csched_pool` fires at cycle 10,038 (and one cycle after the release
  of every reset of one or two edges tried, at 10,000 and 12,345 on seed
  808). With assertions off, the links send `LmTrainAck` from cycle
  10,149, `LmConfirm` from 10,279 and Acks from 10,505, and initialization
  ends at 18,231. `sim_reset` (16 cycles at 22,000) sends an `LmTrainAck`
  at 22,128 without the assertion.

## Link word counters

- Stimulus: `make test-sim_link_words` (seed 5102, 20% load both ways,
  peers 1 to 4, traffic from cycle 8,426 to 14,000), and the word check at
  the end of every run.
- Expected: `WORDS_SENT` counts every word the PCS took and
  `WORDS_RECEIVED` every word with the valid strobe (Counter window), to
  within the snapshot timing.
- Seen on the RTL of bdfce67, with the initialization check above left out in a local build:
  `WORDS_SENT` of link 0 reads 2,649 where the PCS took 12,073 to 19,690
  words since initialization, and between two snapshots about 1,200 cycles
  apart `WORDS_SENT` of link 1 grows by 19 against 993 to 1,156 words
  taken and `WORDS_RECEIVED` of link 0 by 23 against 1,003 to 1,159. All 96
  comparisons miss.

## Class shares of a port

- Stimulus: `make test-sim_wfq_class` (seed 5103, peers 1 to 4 and 6 to 9
  keep classes 0 to 3 toward our port 8 backlogged with 1,500-byte
  packets, `CLASS_WEIGHT_8_LO` = 0x04030201, `NEED_CAP` = 2,048, window
  from 5,000 to 21,000 cycles after configuration).
- Expected: two non-strict classes charged bytes that, over their weights,
  differ by at most 2L/w_i + 2L/w_j (Grant selection, Share bound), so the
  shares come out at about 10%, 20%, 30% and 40%.
- Seen on the RTL of bdfce67, with the initialization check above left out in a local build:
  the port carries 99.5 Gb/s, and classes 0 to 3 get 49.97%, 49.96%, 0.07%
  and 0.00% of it. Classes 0 and 3 differ by 235,138 bytes per unit of
  weight against a bound of 5,120.
