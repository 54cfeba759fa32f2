# Top-level failures

Cases where the design disagrees with the interface specification or misses a
target, as found by aln_sim. Each case gives the stimulus, what is expected and
what the design does.

## 241-byte packets reach about half of the offered load

- Stimulus: 241-byte packets toward the 63 other cards, spread evenly over
  every port and class, at 50% and at 95% of 800 Gb/s, default registers,
  F = 100, the peers sending nothing toward us (`aln_sim --seed 606
  --load 0.95 --pkt-min 241 --pkt-max 241 --dst-cards 0-4,6-63 --src-cards
  none --cycles 30000`).
- Expected: delivered goodput close to the offer. The design review's DR-12
  case names this load and the spray has two data lanes for its 1.86 cells a
  cycle, so the run should deliver about 760 Gb/s at 95%.
- Seen: 257 Gb/s delivered of 400 offered at 50%, 366 to 373 of 760 at 95%.
  No loss or duplicate, the credit invariant holds. The ingress stream never waits for
  `s_axis_tready` and only 1.4 to 1.6 commands are outstanding on average.
  `tm_report_ready_o` is low in 20,439 (50%) and 28,046 (95%) cycles while a
  depth report waits, so the block takes well under one report a cycle, and
  the TM backlog grows. The fabric links toward us carry only credit and
  reachability cells, yet our receivers send 125 to 164 Naks per link with no
  corrupted word (180 on link 0 at 95%), which looks like receive overruns
  behind a slow control-cell consumer. A credit cell sent by a peer reaches
  a dequeue command about 500 cycles later instead of about 130.

## VOQ-state cells from many sources stall the receive path

- Stimulus: no traffic in either direction. The 63 peers send only their
  VOQ-state refresh cells, one VOQ every 512 cycles each (fresh until they
  adopt our session), about 0.12 cells a cycle in all. Clean links.
  `aln_sim --seed 5 --load 0 --peer-load 0 --cycles 30000`.
- Expected: every cell is taken without a Nak, since no word is corrupted,
  and every peer adopts exactly one session.
- Seen: our receivers send 73 to 75 Naks per link, the fabric endpoints run
  out of replays and retrain 12 times per link, and 59 of the 63 peers are
  given a second session (122 adoptions). With `--peer-refresh 2048` (0.03
  cells a cycle) the links still retrain 8 times. With 16 sending peers
  (`--src-cards 1-4,6-17`) 17 links Nak once at the same moment and 2 peers
  get a second session. With 1 or 4 sending peers, or with no VOQ-state cells
  from the peers, the links stay clean. The receive path seems to stop for
  thousands of cycles while the block opens sessions for many sources.
- The second sessions follow from the delays. A fresh VOQ-state cell sent
  before the peer adopted is held up by the replays and arrives after the
  peer has synchronized, so the block remembers it and opens a new session
  once the `REORDER_TIMEOUT` hold-off is over, flushing that peer's contexts.
  The specification asks for exactly this (Sessions, destination table and
  hold-off), so any long delay of a fresh cell costs the pair a session and
  its packets in flight. Dropping a remembered request when a non-fresh cell
  of the current session arrives after it would avoid that.

## Writing POOL_BYTES fires a pool assertion

- Stimulus: after initialization, before any traffic, the APB master writes
  `POOL_BYTES` = 32,768 (`sim_pool_9216`, which then sends 9,216-byte packets
  from every peer into port 0).
- Expected: the write takes effect. 32,768 is above the minimum the
  specification sets (the larger of `NEED_CAP` and 9,216, plus one quantum,
  so 16,896 at the defaults), and `POOL_BYTES` may change at any time
  (Registers).
- Seen: in the cycle after the write the assertion
  `aln_csched_pool.room_within_pool` fails ("room 262144 beyond the pool
  size") and the simulation stops at cycle 8,277.

## Receive overruns on clean links with four sending peers

- Stimulus: both directions at 50%, only peers 1 to 4 sending toward us,
  clean links (`aln_sim --seed 1212 --load 0.5 --src-cards 1-4 --cycles
  30000`, test `sim_both_50_4src`).
- Expected: no overrun. A receiver signals XOFF while both of its cell
  buffers are full and the fabric stops new cells and replays under XOFF, so
  a cell never completes into two full buffers (Link protocol, Receiver).
- Seen: `NAKS_SENT_OVERRUN` is 1 to 4 on 22 of the 24 links, 39 in all, and
  the fabric counts the same 39 Naks on clean links. Every packet is
  delivered and the delivered, segmented, dequeue and per-context counters
  agree with the harness. The sixteen-peer run `sim_wfq_share` shows 3 such
  Naks.
