# Top-level failures

Cases where the design disagrees with the interface specification or misses a
target, as found by aln_sim. Each case gives the stimulus, what is expected and
what the design does.

## Receive overruns on clean links

- Stimulus: any run with peer traffic toward us, for example both directions
  at 95% from every peer (`aln_sim --seed 303 --load 0.95 --cycles 30000`,
  test `sim_both_95`) or at 50% from peers 1 to 4 (`aln_sim --seed 1212
  --load 0.5 --src-cards 1-4 --cycles 30000`, test `sim_both_50_4src`).
- Expected: no overrun on a clean link. Each receiver holds two cells toward
  the egress merge and signals XOFF while both are full, and the merge takes
  cells faster than 24 links deliver them (Link protocol, Receiver).
- Seen: the fabric counts Naks on clean links in many such runs, and
  `NAKS_SENT_OVERRUN` read through the counter window gives the same
  numbers. There are 1 to 5 per run today (`sim_reset`: 4, the 200,000-cycle
  target run: 3), down from 25 to 181 earlier. Every packet is delivered, and
  the delivered, segmented, dequeue and per-context counters agree with the
  harness.

## 241-byte packets from every peer outrun the VOQ-state path

- Stimulus: 241-byte packets at 95% in both directions, every peer sending
  (`aln_sim --seed 606 --load 0.95 --pkt-min 241 --pkt-max 241 --cycles
  30000 --require-goodput 0.995`, test `sim_241_95`).
- Expected: goodput of at least 99.5% in both directions, and a drain within
  30,000 cycles. The VOQ-state cells of 63 sources are taken at their
  worst-case rate, so none is dropped and no credit cell asks for a resend.
- Seen: our credit cells carry 98 resend requests, the egress delivers
  99.39% of the 772 Gb/s offered, and 106 packets from the peers are still
  waiting when the drain limit ends the run. The ingress reaches 100%. The
  fabric counts 5 Naks on clean links.
