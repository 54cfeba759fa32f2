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
- Seen: the fabric counts Naks on clean links in every such run, and
  `NAKS_SENT_OVERRUN` read through the counter window gives the same
  numbers. With every peer sending there are 25 to 181 per run
  (`sim_both_95`: 181, about 8 per link), with four peers 1 to 39. Every
  packet is delivered, and the delivered, segmented, dequeue and
  per-context counters agree with the harness.

## 241-byte packets from every peer end in a resend storm

- Stimulus: 241-byte packets at 95% in both directions, every peer sending
  (`aln_sim --seed 606 --load 0.95 --pkt-min 241 --pkt-max 241 --cycles
  30000 --require-goodput 0.995`, test `sim_241_95`).
- Expected: goodput of at least 99.5% in both directions. The VOQ-state
  cells of 63 sources are taken at their worst-case rate, so none is dropped
  and no credit cell asks for a resend.
- Seen: our credit cells carry 6,262 resend requests. The peers answer each
  with an entry of every VOQ that is not empty, as the specification asks
  (Control cells, credit cell `resend`), and send 57,314 VOQ-state cells
  against 8,204 data cells. The egress delivers 8.2% of the 772 Gb/s offered
  and does not drain in 30,000 cycles, while the ingress reaches 98.2%. The
  fabric counts 4,561 Naks on clean links, about 190 per link.
