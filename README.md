# Alnaslink-CF

Alnaslink-CF is a fabric adapter for a cell-switched router chassis of up to 64
line cards. It carries packets between a line card's traffic managers (TM) and
24 fabric links of 50 Gb/s: ingress packets are cut into cells and sprayed over
the links against credit from the destination, every link runs an Ack/Nak retry
layer, and egress cells are put back in order per source and class and rebuilt
into packets. It is written in SystemVerilog for one clock of 425 MHz on ASAP7.

```
                 ingress TM                                   egress TM
   2048-bit stream |  depth reports / dequeue         2048-bit stream ^
                   v      ^                                          |
              +---------+ |  +---------+                        +----------+
              | aln_seg | +--| aln_voq |<-- credit cells ---+   | aln_reasm|
              +---------+    +---------+                    |   +----------+
                   | cells        | VOQ-state cells         |        ^ whole packets
                   v              v                         |        |
              +-------------------------+   link masks  +--------------------+
              |        aln_spray        |<--------------|      aln_rob       |
              +-------------------------+   aln_reach   | merge, reorder,    |
                   | 3 ring writes a cycle      ^       | 4,096-cell buffer  |
                   v                            |       +--------------------+
        +-----------------+   +-----------+     |          ^   |  E, releases
        | 24 x aln_ltx    |   | aln_lmgr  |-----+          |   v
        | ring, retry,    |<->| link state|          +------------+
        | CRC-32          |   | rescue    |          | aln_csched |-- credit cells --> aln_spray
        +-----------------+   +-----------+          +------------+
                   |                 ^                     ^ VOQ-state cells
                   v                 |                     |
             24 PCS tx words   +-----------------+  cells  |
                               | 24 x aln_lrx    |---------+--> aln_rob
             24 PCS rx words ->| framing, checks |
                               +-----------------+
                           aln_csr: APB4 registers
```

The specification is `doc/interface.rst`, the design is described in
`doc/architecture.rst`, and the review findings with their tests are in
`doc/design_review.rst`. The link protocol models are described in
`doc/link_models.rst`.

## Features

Every unit is in RTL, wired at the top (`rtl/top/aln_top.sv`) and tested on
its own or in the top-level harness:

- Segmentation of the 2048-bit ingress stream into cells with unaligned
  packing, two cells a cycle and a 14-bit sequence per destination and class.
  Packets of commands issued before a session adoption are discarded and
  counted.
- The VOQ unit: 8,192 VOQs in a table split by writer, so a depth report, a
  credit entry and a command retirement are each taken every cycle on any
  VOQ, with forwarding between operations on one VOQ. Four decision banks,
  each with its own dirty bitmap, pipeline and rows, work out balances,
  needs, levels, returns and commands for up to four VOQs a cycle, with the
  refresh sweep handed to the bank of its VOQ (it takes at most every second
  decision of that bank while its changed VOQs wait). The VOQ-state packer
  takes one entry from each bank a cycle. Commands are charged packet by
  packet as the segmenter reports them. Per-context send windows, VOQ-state
  cells with change stamps paced per destination, resend on request, and
  sessions at the source.
- Spraying over 24 links by queued bytes through a pipelined shortlist, with
  a third lane for rescued and control cells and fencing of links that leave
  UP.
- The link layer on every link: 64-cell replay ring with SECDED, CRC-32 and
  CRC-16, Ack/Nak with coalesced Acks, NAK_SCHEDULED, replay timer and
  REPLAY_NUM, flow control with replays and the replay timer held under XOFF,
  Naks marked as overrun or error, a cell age limit after which a link fails
  and is rescued, framing and relock, failure of a link that delivers no word
  for 64 cycles (`DARK_LIMIT`), fresh training words from a failed link so
  that its far end fails at once, bring-up with training ids, retrain on
  rollover or on an error-rate threshold (`ERR_WINDOW`, `ERR_THRESHOLD`),
  failure of a link that reaches the threshold again within one window of a
  retrain, a hold limit that copies the cells a link keeps too long to other
  links (and retrains a link on probation after a failure), a copy of the
  waiting cells at every retrain, copied cells kept off the link they came
  from for up to 16 cycles, flap damping (`DAMP_*`), and rescue of a
  failed link's uncopied cells. Each receiver holds four cells toward the
  egress merge and a FIFO of 256 words behind them that covers the XOFF
  round trip, so a peer that honours XOFF never overruns it.
- Reachability per link with aging and an atomically swapped link table.
- The reorder unit: a merge that serves links whose receiver holds two cells
  first and takes every link head within a stated bound, control cells into
  route queues that drop and count rather than hold a link, sessions opened
  in two cycles by generation with a background sweep of the old cells,
  reorder in 512 contexts with duplicate, window and session drops, a
  4,096-cell SECDED buffer in 16 banks, whole-packet release at two cells a
  cycle, reorder timeouts and the late-tail discard.
- Reassembly into 2048-bit beats with whole-packet drop and the tuser error
  flag.
- The credit scheduler: entries and grants in separate pipelines, up to four
  VOQ-state entries a cycle in four lanes split by flow behind a 64-cell
  queue, with resend requests on overflow, sessions changed in one cycle,
  need-sized grants from a reservation pool whose size can be written at any time,
  a claim on the pool room for a flow refused for it, with the selection
  steered to that flow until it is granted, the credit audit,
  the pool-byte audit from context reports in VOQ-state cells and reorder's seen bytes,
  port and root shapers charged per grant and refunded with returned bytes,
  strict priority (`CLASS_STRICT_p`) and WFQ (`CLASS_WEIGHT_p_LO/HI`) over the
  classes of each port, and start-time fair queueing over the 64 source flows
  of each (port, class) with `SOURCE_WEIGHT_n`, from per-source tag RAMs and a
  pipelined 64-way minimum.
- APB4 registers with a generated C header (`sw/aln_regs.h`, from
  `sw/registers.tsv` and `sw/events.tsv` by `sw/gen_regs.py`): configuration,
  32 counters per link and 8 per reorder context (48 bits, read through a
  snapshot window), 35 block counters (64 bits, high half latched on the
  low-half read), first-error capture with overflow and re-arm for 18 error
  classes, each with a detail word (sequence, cell header, buffer address and
  syndrome, failure cause and state, context and sequence), flap-damping
  suppression as a class of its own, SECDED error injection into the reorder
  buffer and the replay rings (`ECC_INJECT`, `ECC_INJECT_ARM`), and a level
  interrupt with raw status, enable and pending registers.

The PCS that the block is integrated with must deliver a received word at
least once in every 32 cycles while the far end sends (Fabric links in the
specification). A PCS that holds its receive valid low for 64 cycles on a
healthy link, for a short relock say, fails that link, which costs a rescue
and a damping penalty, where earlier such a gap was survived by replay.

## Build and test

The test command, run by CI, is

    make lint elab model formal coverage mutants-ci

`make coverage` builds every testbench once with coverage counters, runs
every unit and top-level test on those builds and judges them exactly as
`make test` does, known issues included, before it merges the coverage
figures. It therefore stands for `make test` in CI. `make mutants-ci` then
decides every row of the mutant table and takes the unmutated outcome of
each unit test from the coverage run.

| Target | What it runs |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the full and the reduced build |
| `make elab` | Yosys reads both builds and fails on a latch, loop, undriven or multiply driven net |
| `make formal` | SymbiYosys proofs of the library units, the reservation pool, the link transmitter and receiver, the egress merge and the reorder window (see Formal proofs) |
| `make test` | every unit and top-level test in `dv/*/tests.mk`, in parallel, closing with `N passed, N failed` |
| `make coverage` | `make test` with `COVERAGE=1`, then line, branch and cover point figures (see Coverage) |
| `make mutants-ci` | every row of the mutant table: eqy proofs of the rows listed as equivalent, every other row simulated, then the counts (see Mutants) |
| `make sim` | builds the top-level harness `obj_dir/aln_sim` |
| `make sim-reduced` | builds the same harness around the reduced build, `obj_dir_reduced/aln_sim` |
| `make sim-target`, `make sim-target-kill` | the 200,000-cycle target runs, outside CI |
| `make -j3 sim-sizes-long`, `make sim-loss-long` | the packet-size sweep over 200,000 cycles a size, and fabric losses for 100,000 cycles, outside CI |
| `make sim-sweep-recovery` | the kill run over 40,000 cycles and the error burst on 16 named seeds each, outside CI |
| `make sim-sweep-targets` | `make sim-target`, `make sim-target-kill` and the weighted-share run on 8 named seeds each, outside CI |
| `make -k sim-sweep-sizes` | every packet-size test on 3 named seeds, outside CI |
| `make synth` | synthesis and pre-placement timing of every unit on ASAP7, outside CI (`syn/README.rst`) |
| `make mutants` | every row of `dv/mutants/mutants.tsv` including the listed survivors, outside CI |
| `make mutants-eqy` | the eqy proofs alone |
| `make link-planted` | each link-protocol counterexample test against a copy of the RTL without its fix, outside CI |
| `make model` | the Murphi models of the link protocol with rumur |

### CI time

The CI run must finish in 120 minutes on two cores, so its CPU total must
stay well under 240 CPU minutes of a core like those of the 8-core machine
we share. Every step reports its own CPU time (user and system time of all
its processes): `dv/run_tests.sh` gives each test's and the binary build's,
`dv/mutants/run.py` each row's and each unit's, and `dv/mutants/eqy.py` each
proof's. These are the measures taken to make the run fit.

- `make coverage` stands for `make test`, so every testbench is built and
  every test run once.
- The slow-path C++ of every testbench (constructors, and with coverage one
  registration call per coverage point) is compiled at `-O0`
  (`OPT_SLOW`). The slow group of the instrumented credit-scheduler
  testbench took 16 CPU s this way, and at `-O1` it had not finished after
  256 CPU s when we stopped it (it was the 17-minute tail of the
  instrumented build before).
- Every Verilator build goes through ccache when it is installed, and
  `.ci/run` keeps one cache for the whole run.
- The mutant copies are built without output groups (`OUTPUT_GROUPS=0`),
  so that a copy recompiles only the files its mutant changes. Two spray rows
  took 69 CPU s this way against 141 CPU s with one group.
- The rows listed as equivalent are proved and not simulated, every row stops
  at its first failing test (the one that killed it last time), and the rows
  of the units with the longest builds start first.

Coverage kinds were not cut, because the target needs line and branch
figures (both from `--coverage-line`) and the cover points
(`--coverage-user`), and toggle coverage is not collected.

The last clean-clone run of `.ci/run`, at 9f6bde2 with an empty HOME on the
8-core machine beside two layouts, passed in 59.0 minutes wall and 252
CPU minutes (14,192 s user and 941 s system). The run before it, at 745c20d
beside two seed runs, took 26.8 minutes wall and 128 CPU minutes. The steps below are those of an
earlier run at f57e6ee, which took 71.5 minutes wall and 305 CPU minutes
(17,146 s user and 1,159 s system) beside two layouts:

| Step | CPU time | Figures |
| --- | --- | --- |
| `make lint elab model formal` | about 25 minutes | lint clean, elaboration clean, both Murphi models without error, nine proofs pass |
| `make coverage`, 25 instrumented binaries | 2,427 s | built in 449 s wall |
| `make coverage`, tests | 5,517 s | 198 passed, the nine listed in the known issues failed as listed |
| `make mutants-ci`, 63 simulated rows | 5,966 s | 61 killed, 2 waived |
| `make mutants-ci`, eqy proofs | 2,956 s | 13 proved, m042 and m050 not decided (listed) |

The last CI run before coverage and the mutants joined it did about 126 of
these CPU minutes (`make lint elab model formal test`) in 31 minutes. At that
rate the command above takes about 75 minutes, which is inside CI's 120, but
on two cores as fast as ours it would take about 150, so the margin rests on
the CI machine being as fast as it was then.

Tools: Verilator 5 with `verilator_coverage`, slang, Yosys with
`read_slang`, SymbiYosys and eqy with the ABC engine and the Yices and
Bitwuzla solvers, git, Python 3, a C++17 compiler and zlib (Debian package
zlib1g-dev), and ccache, which every Verilator build uses when it is installed; `make synth`
also needs OpenROAD and the ASAP7 platform of the OpenROAD flow; `make model`
needs rumur. `.ci/run` installs the Debian packages it needs and checks
that the other tools are there. `JOBS` sets the parallel Verilator and compiler jobs and `TEST_JOBS` the
tests run at once (both default to the number of cores).

A typical top-level run:

    make sim
    ./obj_dir/aln_sim --seed 3 --load 0.95 --cell-err 1e-4 --kill-link 7@20000 --cycles 200000

It prints delivered, lost and duplicated counts per context and each target's
measured value, reads the block's counters through APB and compares them with
its own counts, and exits non-zero on any mismatch, assertion, Nak on a clean
link or watchdog. `dv/sim/README.rst` lists its options.

The unit testbenches sit in `dv/<unit>`. The link testbench (`dv/link`)
runs one RTL link end against an independent C++ endpoint and back to back,
including XOFF holds, the age limit, flap damping, the error-rate retrain and
the protocol models' counterexamples. The top-level tests are in `dv/sim`
(traffic, resets, backpressure, the weighted-share target), `dv/sim_reset`
(the shortest block resets with every peer sending), `dv/sim_link`
(link kills by direction, during a replay, returns, flaps, XOFF holds, error
bursts, kill series and control-cell drops, each with no loss or duplicate and
a 1,275-cycle recovery limit) and `dv/sim_irq` (one error class raised from its
real cause, with capture, detail word, status, write-one-to-clear, re-arm and
`irq_o`: malformed cells of each kind, link failure, damping, an error-rate
retrain, a data cell lost for good inside a fabric element, and single and
double bit errors injected into the reorder buffer and a replay ring). Each
interrupt round is also timed against its cause at the ports.

Recovery is measured as the specification defines it (Fabric and test
conditions): every cycle that a busy context waits is charged to the latest
disruption at or before it, and the longest wait of any context after any
disruption is the figure.

Goodput is taken over the packets created inside the measure window, which
opens 5,000 cycles (`--warmup`) after traffic starts and closes when the
offered traffic ends. The run then drains, and for each direction the bytes of
those packets delivered by the end of the run are divided by their offered
bytes, so the figure can never exceed 100%.

## Measured results

Measured by `make test` unless another target is named. Unit figures come from
the unit testbenches, which drive the unit alone. Every test named passed, or
failed exactly as listed in the known issues, in a clean-clone run of
`.ci/run` at 9f6bde2. The seed sweeps are outside CI and give the commit
they were run at: every sweep of the table at 4d177d1, with the claim steer. The figures of the other rows were read from the test's log at the
commit that the row names, or, where it names none, at an earlier commit
whose RTL may predate the last changes; the size sweep of
`make -k sim-sweep-sizes` was last run on the RTL of ced41ad.

| Quantity | Target | Measured | Test |
| --- | --- | --- | --- |
| Link throughput, full cells, no errors | 99% of strobe rate less alignment | 99.16% | `link_tb_throughput` |
| VOQ table, depth reports on one VOQ | one a cycle | 0.998 a cycle, 2.04 table operations a cycle in all | `voq_table_rate` |
| Reorder unit accept and release, full cells | two in, 1.9 out a cycle | 2.000 in, 1.998 out | `rob_reorder` |
| Every reorder-buffer cell usable with egress held | all 4,096 cells taken, no timeout | 4,096 taken, no timeout | `rob_full_buffer` |
| Longest wait of a link head at the egress merge | the testbench's bound of 243 cycles for any head | 14 cycles | `rob_link_hold` |
| Data heads of the merge alone, 6 to 24 links holding two cells, busy banks | any data head within 49 cycles, a cell with k cells ahead within (k + 1) x 50 | 48 cycles with all 24 links in one bank busy every second cycle, 145 for a cell with two ahead (bound 150) | `rob_merge_bound` |
| Release order with reassembly held, four contexts waiting 150 cycles apart and four fresh packets | held packets first, the longest wait first | in order, ahead of the four others | `rob_held_order` |
| Data cells the merge takes a cycle, bank blocks in 46 to 74% of cycles, two or more links urgent | at or above the rate before the bank blocks were registered | 0.97 to 1.92 a cycle over six mixes with the age order of the first lane and the release order, each at or above its floor (the test's seed); the floors are the lowest rate of four traffic seeds measured at d0e696f | `rob_merge_rate` |
| Receive FIFO with the head held, four-word cells at the link rate, F = 100 with lost XOFF words and F = 157 | no overrun, no Nak, nothing lost | none in 42 runs each (21 seeds, endpoint and RTL far end); at most 208 and 228 words of waiting cells of 256, against 252 and 256 derived | `link_tb_xoff_f100`, `link_tb_xoff_f157` |
| 64-byte packets on all 24 links at the link rate, link ends honouring XOFF | no overrun | 6,840 cells, no overrun, 1.83 merged a cycle (1.87 with the turn pointer), at most 120 words waiting in a FIFO (one seed) | `rob_small_cells` |
| 64-byte packets from every peer with the reorder buffer full, every link held with XOFF | no overrun Nak toward fabric elements that honour XOFF | 0 overruns and 0 overrun Naks on all 24 links (612 before the receive FIFO) | `sim_xoff_fill` |
| Reassembly output | one beat a cycle | 1.000 beats a cycle | `reasm_stream` |
| Four peers, 9,216-byte packets, one 100 Gb/s port | at least 97% | 100.3% (unit), 100.2 Gb/s by hand at the top level | `csched_wfq_refund` |
| Weighted shares of 16 sources into one port, 1,500-byte packets (548 bytes returned per grant), by delivery rate over the window | within 3% of the weighted share | worst 0.09% (seed 1655) | `sim_wfq_share` |
| Same on 8 seeds | within 3% of the weighted share | worst 0.75% (share-05, seed 9505), every seed passes, at 4d177d1 with the claim steer, the same figures as at 59dacd5. With 256-byte packets, which return nothing, the same seeds gave 2.61% (share-03, the weight-4 source that loses every tie) at ff163ee, run by hand with the sweep script | `make sim-sweep-share` |
| Tag of a flow whose 2,048-byte grants return 256 to 1,792 bytes after the virtual time has moved on (unit) | the rule of the specification, the tag charge equal to the used bytes over the weight | every tag as the rule gives it over 40 rounds, 38 returns below the virtual time, final tag equal to the charge of the used bytes | `csched_tag_charge` |
| Same for the class tags of two classes of one port, class weights 1 and 4 (unit) | the same | every class tag as the rule gives it over 40 rounds, 35 returns below the port's virtual time, final tag equal to the charge | `csched_class_tag_charge` |
| Four peers, 9,216-byte packets into one port, pool cut to 32 KB | port at 50 Gb/s or more | 99.1 Gb/s | `sim_pool_9216` |
| A flow refused for pool room while others lead its row (three sources tied with it) or its port (two classes with smaller keys), or while `POOL_BYTES` is cut below its claim, with 9,216-byte grants and room for one (unit) | every packet granted, no pause between grants beyond the testbench's bound of 410 cycles, the claimant decided within 16 cycles of the room covering its claim | 51, 36 and 53 grants, largest pause 357, 350 and 357 cycles, claimant decided within 12, 11 and 12 cycles; all three stop granting on f5d32c6 | `csched_claim_tie`, `csched_claim_class`, `csched_claim_pool_write` |
| Cards 0 and 1 keep class 7 of port 9 backlogged with 9,216-byte packets and card 2 class 6, with a 16 KB pool that takes one grant | every packet delivered, no pause of 4,000 cycles | 18, 18 and 32 packets offered and delivered; deliveries stop at cycle 9,470 on f5d32c6 | `sim_pool_claim` |
| Reduced build, legal pools of 17,992 and 89,525 bytes that hold one grant of up to 9,728 and 64,512 bytes, random traffic, cell errors, lost Acks and a link kill | every packet toward us delivered, the run drained | both drain with every packet delivered; grants stop on f5d32c6 at about cycles 28,500 and 12,100. Run by hand at 4d177d1 with the tests' arguments, 14 seeds of the first and 17 of the second drain, among them the eight on which f5d32c6 stops (61, 62, 2603 and 2608, and 52, 57, 59 and 2701). Seeds 1 to 3 of the first at 25% from the peers, which stop on f5d32c6, deliver every packet but need a drain of up to 200,000 cycles, because that load is about three times what the 17,992-byte pool carries (68 Gb/s delivered) | `sim_pool_claim_small`, `sim_pool_claim_large` |
| Both directions, 95% load, all peers | no loss, no duplicate | 2,084 of 2,084 packets, 100.0% both ways, no Nak on a clean link | `sim_both_95` |
| Ingress only, 95%, 1e-4 cell errors, link 7 killed | 99.5% goodput, 1,275-cycle recovery | 100.0%, 404 cycles | `sim_ingress_95` |
| Goodput at 95% load both ways, 1e-4 cell errors, all peers, 200,000 cycles | 99.5% of the offer, no loss or duplicate | 100.000% ingress (760.0 Gb/s offered), 100.000% egress (770.3 Gb/s offered), 18,639 of 18,639 packets, no packet lost or duplicated; copies after single errors give context duplicates, which are dropped (specification, Hold limit and copies); the same again with the four decision banks of the VOQ unit, and at 59dacd5 with the copy tag, where 172 copied cells went to other links and none back to its own; the same figures at 4d177d1 with the claim steer | `make sim-target` |
| Same with link 7 killed at cycle 20,000 | 1,275-cycle recovery, no loss or duplicate | 100.000% both ways, no packet lost or duplicated, longest stall of a busy context 371 cycles at 4d177d1 with the claim steer, as at 59dacd5 with the copy tag; 509 with the age-ordered merge and held packets first (19685c8); 573 at 43d2535 (947 before the dark-link rule) | `make sim-target-kill` |
| Goodput target run on 8 seeds | 99.5% of the offer | worst 100.000% of both directions, every seed passes, at 4d177d1 with the claim steer, as at 59dacd5 | `make sim-sweep-target` |
| Kill target run on 8 seeds | 1,275-cycle recovery, 99.5% goodput | worst 683 cycles (target-kill-05, seed 9405), the other seven 398 to 664, every seed passes, goodput 100.000% both ways on every seed, at 4d177d1 with the claim steer, the same figures as at 59dacd5 and 79d6cba | `make sim-sweep-target-kill` |
| 241-byte packets at 95%, all peers | 99.5% goodput | 100.000% ingress (760.0 Gb/s offered), 100.000% egress (772.3 Gb/s offered), no VOQ-state cell dropped, drained; goodput counts what the drain delivers, and the throughput inside the window is far lower (`sim_size_241` below) | `sim_241_95` |
| 1e-4 of the data cells toward us lost in the fabric for 30,000 cycles at 95% both ways, then idle | every packet with a lost cell declared lost, nothing else lost or duplicated, pool back at `POOL_HELD` 0 within the release bound | at 2b3367e: 5, 3 and 3 cells lost, no other packet lost and none duplicated, `POOL_HELD` 0 from 19,427, 11,887 and 8,756 cycles after the last loss (release bounds 27,024, 19,856 and 27,024 cycles), the second run with every tenth VOQ-state cell toward us dropped, the third with card 9's source restarted. The same arguments on more seeds, run by hand through no make target: `sim_loss_95` on 4131 and 4141 passes (8,701 and 28,864 cycles after the last loss) and on 4111 fails, because the run does not drain within its 40,000 cycles although `POOL_HELD` is 0 from 8,632 cycles after the last loss (not yet analysed); `sim_loss_reports` on 4112, 4132 and 4142 passes (14,197, 20,445 and 9,657 cycles); `sim_loss_restart` on 4113 passes (10,692 cycles), and 4133 and 4143 were not run for lack of time. The worst delay from a loss to `POOL_HELD` 0 is on seed 4141, whose loss at cycle 13,630 was released at 43,010, about 1,000 cycles after the traffic ended. Its context kept receiving cells less than `REORDER_TIMEOUT` apart, so its timeout fired only after the traffic ended, which is the case the bound counts from the loss (review finding PC-4). Seed 4132 (20,445 cycles) is the same case | `sim_loss_95`, `sim_loss_reports`, `sim_loss_restart` |
| 1e-4 of the data cells toward us lost in the fabric for 100,000 cycles at 95% both ways, then idle | the same | 10 cells lost, 10 packets declared lost and no other, no duplicate, `POOL_HELD` 0 from cycle 112,642, 26,246 cycles after the last loss (bound 27,024), seed 4201, at 2b3367e | `make sim-loss-long` |
| Link killed in each direction, in a replay, returned, flapping, XOFF held, at 95% both ways | 1,275-cycle recovery, no loss or duplicate | with the dark-link rule: kill both ways 458 cycles (885 before), in 484 (874), out 498 (518), in a replay 625 (1,077), return 583 (1,015); kill in read at 50b5859, the others at ff3e411, before the FAILED state lost its alignment words. Flap (500) and XOFF hold (593) were not run again | `sim_link_kill_*`, `sim_link_return`, `sim_link_flap`, `sim_link_xoff` |
| Interrupt after its cause, at the ports | within the testbench's bound after the cause (16 cycles, the timeout 771), since the specification gives no latency | link failure 69 cycles after the last word of a dark link (`DARK_LIMIT` 64, `sim_irq_link_kill` at 43d2535; 325 after the last alignment word before the rule), suppression 70 cycles after the last word (`sim_irq_damping` at 50b5859), error-rate retrain 4 cycles after the fourth bad cell, reorder timeout 2,235 cycles after the last cell (`REORDER_TIMEOUT` 2,048) | `sim_irq_link_kill`, `sim_irq_damping`, `sim_irq_retrain`, `sim_irq_reorder_timeout` |
| Seven links killed 1,500 cycles apart | 1,275-cycle recovery, no loss or duplicate | 756 cycles at 50b5859 (693 before the dark-link rule) | `sim_link_kill_series` |
| The kill of `make sim-target-kill` over 40,000 cycles, 16 named seeds | 1,275-cycle recovery on every seed | 421 to 696 cycles (worst kill-11) at 4d177d1 and again at 6e64180 (the registered ring write), and all 16 seeds pass, the same figures as at 59dacd5; 381 to 740 at 467fa51 | `make sim-sweep-kill` |
| Error burst on one link, retrained by error rate | 1,275-cycle recovery, no loss or duplicate | 728 cycles on seed 2108, 929, 767 and 820 on seeds 2203, 2204 and 2206, no loss or duplicate, with the age-ordered merge and held packets first (19685c8); 781, 894, 1,175 and 1,126 at 50b5859 | `sim_link_err_burst`, `sim_link_err_burst_2203`, `_2204`, `_2206` |
| The error burst of `sim_link_err_burst` on 16 named seeds | 1,275-cycle recovery on every seed | every seed passes at 4d177d1 and again at 6e64180 (the registered ring write), 657 to 1,064 cycles (worst burst-04), the same figures as at 59dacd5 (the RTL of the copy tag); 632 to 944 at 4c5c31f, and the rise between the two was not analysed | `make sim-sweep-burst` |
| Reduced build, 5% load, the fabric end of link 1 sends no Ack or Nak for 3,000 cycles | no copied cell back on the link it came from while another link reaches its destination, and a copy on another link within 651 cycles of a held cell's first send, or within the later bound after a copy that ended early (`dv/sim/README.rst`, Checks) | no cell back on link 1, every held cell copied in time, at 4c1b527: longest wait 652 cycles on the test's seed 2401, for a cell that a copy ended early before (later bound 869), and 529 to 559 cycles on seeds 2402 to 2406, run by hand with the test's arguments | `sim_copy_other_link` |
| Reduced build, 15% load, 1e-4 cell errors | copies after a Nak round go to another link | 8 copies, none back on its own link (seed 2504), and seed 2505 by hand the same, at 4c1b527 | `sim_copy_after_nak` |
| Murphi message model (three parts) | finish within 5 minutes, no error | 4,238,174 states, 213 s on two threads, no error, with the fresh training words of a failed link and the quiet FAILED state of an end that a fresh peer word failed (3,249,125 states before both) | `make model` |
| Murphi pipeline model | finish within 5 minutes, no error | 141,610 states, 50 s, no error | `make model` |
| Pool-byte audit, lost, repeated and late reports over eight contexts (unit) | every lost byte released once, never before reorder has passed its cell | 19 releases, all lost bytes back, share exact, 200 reports of which 42 lost, 36 repeated and 25 late, 5 queries, at 2b3367e | `csched_audit_reports` |
| Pool-byte audit, eight contexts report their losses while window answers of another source arrive in every free cycle (unit) | every lost byte released once | 8 releases beside 856 window answers, at 2b3367e | `csched_audit_answer_load` |
| Pool-byte audit, a context that always holds cells beyond E loses two cells (unit) | every lost byte released once | 2 releases, 260 bytes, the second decided at a settled E without a query, at 2b3367e | `csched_audit_busy` |
| Seen counts of the pool audit against the testbench's model, with jobs that give the pool fewer bytes than their cells carried (unit) | every answer exact, every context quiet after the drain | 12,343 answers, 376 short jobs, at 2b3367e | `csched_seen_short` |

The packet-size sweep offers packets of one size from every peer toward us
and from us toward every peer at 95% of the lesser of 800 Gb/s and what the
streams carry at one packet a beat, with 1e-4 cell errors on every link. A
packet starts at byte 0 of a beat (interface specification, Ingress
packets), so n bytes take ceil(n / 256) beats and the streams carry at most
n x 8 x 425 MHz / ceil(n / 256) of them. That is 217.6 Gb/s at 64 bytes and
436.9 Gb/s at 257 bytes, which take two beats, so those runs offer 206.7 and
415.1 Gb/s. From 240 to 256 bytes and at 1,500 and 9,216 bytes the streams
carry more than 800 Gb/s and the offer is 760 Gb/s. Goodput counts the bytes
of the packets created in the window that are delivered by the end of the
run, drain included. Throughput is the offered rate less the growth of the
backlog over the window (`dv/sim/README.rst`, Measures), so it shows whether
the block keeps up. The target for both is 99.5%, with no loss or duplicate,
no Nak or overrun on a clean link, no control cell dropped and every
VOQ-state and credit cell accounted for (`dv/sim/README.rst`, Checks). Each
size is its own test over a 16,700-cycle window.

Every row is from the test's own seed, measured in `make coverage` at
745c20d, which gave the figures of 07b2044 and 1fef1f9 at every size but
64 bytes (81.0% and 74.0% at 07b2044); the seeds of `make -k sim-sweep-sizes` (9601 to 9603) were not run
on this RTL. Throughput above 100% is backlog from the warmup that drains
inside the window. The peers' rate toward us varies by about 1 Gb/s with the
seed.

| Size (bytes) | Offered in, out | Goodput in, out | Throughput in, out | Other findings | Test |
| --- | --- | --- | --- | --- | --- |
| 64 | 206.7, 210.2 Gb/s | 100.000%, 100.000% | 81.2%, 76.4% | no VOQ-state cell dropped | `sim_size_64` (known issue) |
| 65 | 209.9, 213.4 Gb/s | 100.000%, 100.000% | 80.7%, 76.9% | | `sim_size_65` (known issue) |
| 127 | 410.2, 416.9 Gb/s | 100.000%, 100.000% | 81.8%, 78.1% | | `sim_size_127` (known issue) |
| 128 | 413.4, 418.6 Gb/s | 100.000%, 100.000% | 81.9%, 74.3% | | `sim_size_128` (known issue) |
| 240 | 760.0, 772.2 Gb/s | 100.000%, 100.000% | 81.4%, 72.7% | | `sim_size_240` (known issue) |
| 241 | 760.0, 772.7 Gb/s | 100.000%, 100.000% | 78.8%, 69.8% | | `sim_size_241` (known issue) |
| 256 | 760.0, 771.1 Gb/s | 100.000%, 100.000% | 81.6%, 77.2% | | `sim_size_256` (known issue) |
| 257 | 415.1, 421.2 Gb/s | 100.000%, 100.000% | 102.9%, 103.8% | | `sim_size_257` |
| 1,500 | 759.7, 774.2 Gb/s | 100.000%, 100.000% | 103.5%, 103.1% | | `sim_size_1500` |
| 9,216 | 760.0, 782.7 Gb/s | 100.000%, 100.000% | 103.0%, 102.4% | | `sim_size_9216` |

No run showed a Nak or an overrun on a clean link, a loss or a duplicate.
The runs of 64 to 257 bytes reach 100% goodput only because the backlog
they build in the window is delivered in the drain. The test seeds of 64,
128, 240 and 257 bytes were run before the cell accounting was complete,
and every other run accounted for all its VOQ-state and credit cells. The
figures are of the RTL of ced41ad with the harness of 5ba39c7, except the
rows of 64 and 241 bytes, which were measured again on their test seeds with
the four decision banks of the VOQ unit. The other sizes were not run with
the banks.

Each size test takes 50 to 115 s of CPU time, depending on the load of the
machine (one run of each test and the three sweep runs of each size,
without coverage, on the shared 8-core machine). One run of each of the ten
took about 670 s in all, which is under 6 minutes of a two-core CI run
before the coverage overhead. The sizes stay one to a run. The harness
offers one size per run, and a run that mixed sizes would be offered at
the stream limit of the mix, so the small sizes, which miss by the number
of packets a beat, would no longer see their own limit. The window stays at
16,700 cycles, because the throughput of the sizes that pass still moves by
up to 1.4% at that length (101.4% at 1,500 bytes) and a shorter window
would bring that spread close to the target's 0.5% margin.

Synthesis and pre-placement timing at 425 MHz, ASAP7 RVT cells at the slow
corner, measured by `make synth` (RAMs as black-box macros, nets buffered
before timing, details, modes and the commit of each run in
`syn/README.rst`). Each row is from a snapshot of the commit named, so some
predate the last RTL changes. A flat unit is mapped as one netlist. The
hierarchical and split modes keep the unit's direct submodules apart through
mapping (split maps each in a Yosys run of its own) and time the whole unit as
one netlist:

| Unit | Mode | Commit | Worst slack | Total negative slack | Cells | Area (um2, without RAMs) |
| --- | --- | --- | --- | --- | --- | --- |
| `aln_reach` | flat | dc53fa6 | +970 ps | 0 | 23,442 | 3,745 |
| `aln_reasm` | flat | a73a45c | +829 ps | 0 | 118,898 | 15,343 |
| `aln_csr` | flat | 6463ae8 | +749 ps | 0 | 94,578 | 16,525 |
| `aln_seg` | flat | cd7eddd | +883 ps | 0 | 66,884 | 9,855 |
| `aln_lrx` | flat | 3eabc72 | +166 ps | 0 | 51,432 | 7,753 |
| `aln_ltx` | flat | 6e64180 | +96 ps | 0 | 46,270 | 6,668 |
| `aln_lmgr` | flat | b69eaf9 | +153 ps | 0 | 104,000 | 14,071 |
| `aln_spray` | flat | a9c6c52 | +260 ps | 0 | 244,922 | 34,086 |
| `aln_csched` | flat | 311a850 | +402 ps | 0 | 1,243,170 | 141,046 |
| `aln_voq` | split | c52fea6 | +2 ps | 0 | 1,331,947 | 155,912 |
| `aln_voq_table` (alone, the lanes and the four decision banks) | flat | c52fea6 | +73 ps | 0 | 290,748 | 34,383 |
| `aln_csched_audit` (alone) | flat | 2b3367e | +363 ps | 0 | 17,717 | 2,600 |
| `aln_voq_report` (alone) | flat | 04de9b2 | +752 ps | 0 | 5,335 | 773 |
| `aln_voq_decide` (alone, one decision bank) | flat | c52fea6 | -247 ps | -1,073 | 47,414 | 6,277 |
| `aln_voq_state` (alone, VOQ-state packer) | flat | ee8671b | +133 ps | 0 | 71,744 | 9,532 |
| `aln_rob_seen` (alone) | flat | 2b3367e | +1,014 ps | 0 | 23,620 | 3,356 |
| `aln_rob` | hierarchical | b787e83 | +46 ps | 0 | 998,309 | 115,381 |
| `aln_rob_control` (alone) | flat | 60f751a | +346 ps | 0 | 28,034 | |
| `aln_rob_buffer` (alone) | flat | a7393b8 | +304 ps | 0 | 378,723 | 39,735 |
| `aln_rob_merge` (alone) | flat | bd165b6 | +382 ps | 0 | 212,057 | 26,753 |
| `aln_top_reduced` | flat | f366f10 | +43 ps | 0 | 1,862,188 | 235,189 |

The link manager and the spray meet at b69eaf9, where the reader tags each
copied cell with its link and the spray keeps it off that link. The link
receiver was not synthesized again after its one-term change for the
dark-link rule (the registered word strobe toward the manager).

The rows of the segmenter, the spray and the reassembly unit are of their
build from a control module and identical data slices, and the register
block's row is of the split of its own logic into a front end and a status
block. The link transmitter's row is of its registered ring write and
alignment compare. Timed again with the layout's input delays in place of the
path delay limit, it keeps the same worst slack, 747 ps from the spray's
ring write ports and 452 ps to `pcs_tx_word_o`. The moves of the unit-level
logic of `aln_voq`, `aln_csched` and `aln_rob` into submodules were not
synthesized with the whole units, only as layout blocks by the flow's own
synthesis.

The link transmitter and manager meet since their events, detail words and
counter pulses leave through registers (one cycle later at the registers,
as the specification now states).

The VOQ unit meets as a whole at c52fea6, with the retirement seen across an
adoption, by 2 ps. Its worst path runs inside the VOQ-state packer, from the
read pointer of a bank's intake queue to a card's entry count. Every path that
ends in the lanes or the decision banks (`u_table`) has 73 ps or more, the
worst from the register input to a state-table write. A decision bank alone
misses by 247 ps, but only on the path from its `force_open_i` input to its
`read_voq_o` output. A unit run gives each of those ports a third of the
period outside the bank, whereas inside the unit the first is a compare of
a register and the second drives the read addresses of the lane RAMs, both
in `aln_voq_table`, which meets alone by 73 ps. The parts of the whole run
were mapped in 33 minutes of Yosys, and OpenROAD timed the 1.33 million
cells in 12 minutes with 16 GB allowed.

The reorder unit meets as a whole at b787e83, hierarchical, by 46 ps, with
the seen counts in RAMs. Its worst path runs from the reorder timeout
setting at the register port through a bank's window logic into the
buffer's free list. Its RTL differs from this commit's by the expiry of
owner requests in the dispatcher (`aln_rob_control` meets alone by 346 ps at
60f751a, with its worst path from the probe bank input to the bank block,
not the new logic) and two terms of the window's apply check, which were not
synthesized with the whole unit. At 6aae4fc, before the seen counts, it met
by 104 ps on the path from the buffer's registered code word through the
SECDED decode to the release stage's byte count. It missed by 1,032 ps at 0041ac2 from a
timeout stamp RAM through the dispatcher and both data-lane arbiters of the
merge. The merge now registers the dispatcher's bank blocks (the dispatcher
decides three cycles ahead), the timeout sweep compares stamps a stage before
it judges, and the buffer registers its read data before the decode and its
slot pointer before the context banks. The merge alone was not run at HEAD.
Its synthesized logic is that of 029262e, the commit of its row, because only
assertions were added to it since.
The seen counts of the pool-byte audit (`aln_rob_seen`) took 789,648 cells
in flops at 06ec7de. In six RAMs of 512 rows they take 16,837 cells and meet
alone by 1,019 ps at db9ca40 (`syn/run.sh` with the module named as its
unit, flat, 6 GB of memory allowed), with the worst path from the source
generations into the update register. With five tables for the settled
answers (ten RAMs) they take 23,620 cells and meet by 1,014 ps at 2b3367e.
The release engine (`aln_rob_release`), whose job events now carry E and
the generation, was not synthesized alone, nor was the reorder unit as a
whole. The audit alone grew from 7,460 to 17,287 cells with
the E RAM, the stored starts and the answer queue, and met by 465 ps at
2341431. With the seen bytes and settled flag kept beside E it takes 17,717
cells and meets by 363 ps at 2b3367e, with the worst path from the session
clear input to the aged-start flag. At db9ca40 it missed by 193 ps, while the E of S2's own cycle was
still forwarded at S2.
The buffer alone meets by 304 ps at a7393b8, whose RTL is that of 6aae4fc
(it missed by 72 ps before, on its SECDED flags and the second lane's
allocation). `aln_csched` meets as a whole at 311a850 with the claim
steer, its worst path in the credit packer's age registers
(`u_pack`), so every path through the steer has at least 402 ps, and its
timing run needs 14 GB (`SYN_TIMING_GB`). `aln_spray` meets at b69eaf9 by 205 ps, with the worst
path from a link's slot room to the candidates of a decision slot. The reduced top (`aln_top_reduced`)
meets at f366f10, flat, with its worst path from a reorder-buffer bank to the
release unit's byte count. That netlist was mapped in 2,114 s of Yosys and
timed in about 30 minutes of OpenROAD with 16 GB allowed, so it predates the
timing changes of the link and reorder units. A hierarchical run at 4e9c27a
was stopped after 70 minutes of generic optimization to make room for the
whole units.

## Formal proofs

`make formal` runs SymbiYosys on the RTL itself. Each wrapper in `dv/formal`
drives its unit from free inputs, assumes only what the specification
guarantees about them, and checks the unit's outputs, naming an internal
signal only where the property is about internal state. Sizes are cut down
through the configuration struct or module parameters, or for the reorder
units, which read their sizes from the package, through the proof
configuration `AlnCfgFormal` that `ALN_FORMAL` selects (two cards, two
links, a window of eight sequences). Header fields keep their full widths in
every proof. Every proof in the target is unbounded, and a proof without an
answer (time-out or unknown) fails the target. The whole target took 110 s
of CPU on the last run, most of it in `fv_secded64` and `fv_rob`.

| Proof | Unit and size | Engine | Property |
| --- | --- | --- | --- |
| `fv_fifo` | `aln_fifo`, 4 entries of 8 bits | PDR | order, count, valid and ready against a reference queue, flush |
| `fv_rr_arb` | `aln_rr_arb`, 5 requesters | PDR | one-hot grant to a requester only, grant whenever a request is up, index matches, a waiting requester sees at most 4 grants to others |
| `fv_secded32`, `fv_secded64` | `aln_secded_enc` and `aln_secded_dec`, 32 and 64 data bits | PDR | no error, any single flipped code bit corrected and flagged, any two flagged as uncorrectable |
| `fv_pool` | `aln_csched_pool`, 4 sources and 4 entry lanes, any pool size | k-induction, depth 6 | the bytes held (`held_o`, read as `POOL_HELD`) are the sum of the shares, and no share holds more than was charged to it since it was last cleared, so none goes below zero |
| `fv_ltx` | `aln_ltx`, 8 ring slots, 12-bit sequences | k-induction, depth 8 | apart from a fresh bring-up, ACKD_SEQ moves only to the sequence of the Ack or Nak just received, so no slot is freed that is not acknowledged, and only forward inside the sent range |
| `fv_lrx` | `aln_lrx`, four held cells and a receive FIFO of 32 words | k-induction, depth 10 | every verdict that advances NEXT_RCV_SEQ (a cell passed up, a malformed or a null cell) carries NEXT_RCV_SEQ, and the sequence reported to the link manager follows those verdicts, under any words from the wire |
| `fv_merge` | `aln_rob_merge`, 2 links | PDR | every head is popped before it has waited 2 x 10 + 3 = 23 cycles, and every data head within 2 x 2 + 1 = 5 |
| `fv_merge3` | `aln_rob_merge`, 3 links | PDR | the same at 33 and 7 cycles |
| `fv_rob` | `aln_rob_window`, one bank of 2 contexts, a window of 8, 14-bit sequences | k-induction (Bitwuzla), depth 8 | a context's cells leave the ready list only while accepted and not yet released or dropped, never with an older accepted cell left behind, and no cell is accepted twice |

The assumptions are these. The pool gets grants only within its room and at
most every second cycle (Credit scheduling in the architecture document).
Acks and Naks reach the transmitter from one decoder, so never together. The
receiver's and the transmitter's other inputs are free, the link manager's
included. Three proofs cut logic that their property does not read into
free values: the receiver's CRC-32 and CRC-16 results, so any cell may pass
or fail its check whatever its words, and the transmitter's ring read data
and CRC-32. This only adds behaviour, so a pass still holds for the real
logic. The internal signals named are the shares of the pool and their charge
and clear registers, and the transmitter's pointer past
the highest cell sent. ACKD_SEQ and NEXT_RCV_SEQ are read at the link
manager ports.

The merge proof keeps the buffer's lanes open, never blocks one bank in two
cycles in a row, and models each link as a receiver of four held cells that
completes at most one cell every fourth cycle (a cell is at least four
words). Only the header word of a head is held until its pop, the other
words are free. Two bounds are proved, any head within ten cycles a link
and three more, and a data head within two cycles a link and one more, the
specification's 49 cycles at 24 links. The first holds only while the links
bring less than one control cell a cycle in all, as two or three links of
this model do; at 24 links a control head without the second bit has no
bound (it holds no cell behind it), and in the bring-up of `sim_kill_link`
one waits more than 240 cycles while every other link keeps the second bit.
The simulations assert the specification's two bounds, data heads within 49
cycles and control heads with the second bit within 25. With the age order of the first data lane the proof
passes at two links and at three (about 160 s of CPU, 15 minutes on the
loaded machine), and at four links PDR had no answer after 17 minutes, so
`make formal` runs two and three links (`fv_merge`, `fv_merge3`).
Without the receiver model, with heads that come back faster than the
wire allows, PDR found at four links a control head on link 0 passed over
for 44 cycles while links 1 to 3 kept control heads and link 1 its second
bit, because the control lane serves second-bit links first and its
round-robin pointer then always lands past link 0.

The reorder proof runs one context bank with models of what surrounds it.
The dispatcher sends at most one operation every second cycle and never
beside an insert, and takes a timeout or skip that the bank asks for within
16 cycles. The release engine takes a whole packet off the ready list, and
its release update waits for the dispatcher while the engine may already
take the next packet. Sessions open in any cycle, but a card's generation
never wraps. Inserts are free apart from the merge's pairing rule, so cells
arrive in any order, twice, outside the window or with the wrong session.
One context and one sequence are watched, and the checks follow that cell
from its accept to the release or drop that covers it. For the induction the
wrapper also asserts what ties the context word to the ready list, the
release engine and the dispatcher: a listed packet starts at E with every
cell present, a context has one entry at most and is listed while it has
one, a pending timeout or skip whose version still matches starts at E, and
the bank's pipeline trails the word by its writes. Those read the context
RAM, the ready list and the bank registers by name. The release engine
itself, which reads the slot pointers and sends the cells on to reassembly,
is modelled here and not proved. `make formal-fv_rob_cover`, outside
`make formal`, shows that the checks are not vacuous: it reaches a release
of the watched cell while it is held in 8 cycles and a drop of it in 10.

Each property is also a concurrent assertion in its module
(`aln_csched_pool`, `aln_ltx_retry`, `aln_lrx`, `aln_rob_merge`,
`aln_rob_window`), so every simulation with that module checks it.
`aln_rob_window` tracks the cells of every context from their accepts,
apart from the rows, and checks each release off the ready list against
them. The assertions of `aln_lrx` also check that cells leave toward the
merge in the order they were passed up, through a queue of the sequences
passed up.

That order has a wrapper but no proof yet. `make formal-fv_lrx_order` runs
the order checks of `fv_lrx`, which watch one cell passed up from its
verdict to its pop, at two held cells. PDR had no answer after 25 minutes at
four held cells and after 10 minutes at two, and a bounded run reached only
12 cycles in 2 minutes, so the proof is left out of `make formal`. On a copy
with a cell sent straight to the held cells while the FIFO still holds
cells, PDR reported a failed assertion in frame 29 after 395 s, but
SymbiYosys then stopped with an error in `yosys-witness` while writing the
trace, so no trace was kept. An induction with invariants on the FIFO's
chain of cells, as `fv_rob` does for the context words, was tried. Its base
case took 6 minutes and the induction step had no answer after 8 more, so it
was dropped.

Every proof was run once against a copy of the RTL with a planted bug, a
deliberate test bug listed in `dv/formal/planted.tsv` and applied under
`build/` by `make formal-planted`. Each gave a counterexample:

| Proof | Planted bug | Counterexample |
| --- | --- | --- |
| `fv_pool` | the share update no longer stops at zero | a share above its charges, step 5 |
| `fv_ltx` | an Ack is taken in range up to the written pointer, not the highest cell sent | ACKD_SEQ beyond the sent range, step 4 |
| `fv_lrx` | a cell one behind NEXT_RCV_SEQ counts as in order | a verdict out of sequence, step 7 |
| `fv_merge` | the control lane serves only links with the second bit | a head past its bound, at step 26 to 31 in three runs |
| `fv_rob` | a cell on a slot already taken is accepted again | the watched cell accepted twice, step 6 |

The library proofs were checked the same way by hand (a count that also
rises on a push with a pop, an arbiter pointer that never moves, a
double-error flag raised on single errors). At the 128 data bits the design
uses, the SECDED proof found no answer within 10 minutes, so that instance
is checked only by simulation (`lib_secded`).

## Coverage

`make coverage` runs `make test` with `COVERAGE=1`: every test binary is
built with Verilator line and user coverage in `build/coverage`, each unit
and top-level test writes its counts, and the merged counts must reach 90% of
the lines and of the branches of the RTL in `rtl/aln_full.f`, with every
named cover point of the test plan (`doc/test_plan.rst`) hit. The cover points
are bound into the RTL from `dv/coverage`, and the lines left out of the
figures are listed with their reasons in `dv/coverage/exclusions.tsv` (the
functions that only run at elaboration). The summary per file and cover
point, and the annotated sources, are written to `build/coverage`.

Measured by `make coverage` at 9f6bde2 in a clean-clone run of `.ci/run`
over 241 unit and top-level tests, of which the seven listed in the known
issues failed as listed: 6,308 of 6,349 lines (99.4%) and 7,219 of 7,296
branches (98.9%), with 75 lines and 88 branches excluded, and all 65 cover
points hit. Four of the cover points are raised by top-level runs of their
own:
`RING_ECC_CORRECTED` by `sim_irq_ecc_ring_corrected`, `TM_ERROR` by
`sim_irq_tm_error`, `CONTROL_DROPPED` by `sim_irq_control_dropped` and the
move from ALIGN to FAILED by `sim_irq_link_disable`. A cover point that no
test hits fails the target.

## Mutants

A mutant is a deliberate test bug: one line of a unit's RTL changed in a copy
of the tree, which that unit's own tests must catch. `dv/mutants/mutants.tsv`
is drawn by `dv/mutants/draw.py` with a fixed seed and committed before any
run, and `dv/mutants/survivors.txt` gives each survivor with its reason. Each
row names the commit its line refers to, and the runner follows the line
through later changes. A row whose text has left the RTL leaves the table with
a note (ten rows so far). Two of those faults are back as new rows, m094 on
the line that took over the job of m084 and m095 on m052's line, which is in
the audit again, and `dv/mutants/README.rst` lists what became of each. A stale row, a mutant that does not build, a
time-out or a unit whose unmutated tests fail makes the target fail.

The table holds 78 rows over 14 units (the pool-byte audit adds audit,
report and seen, and the VOQ decision banks add banks, m083 to m094 without
m084), and `make mutants-ci`, which CI runs, decides every row. The rows
listed as equivalent are proved with eqy (`dv/mutants/eqy`), and every other
row is simulated against its unit's tests, the waived rows and the survivors
listed as known issues included. The run closes with the number of rows
killed, proved equivalent, waived, surviving as a known issue and not
decided. `dv/mutants/README.rst` describes the
runner and the proofs. Five test gaps found this way were closed by new
checks (`rob_drop_burst`, the spacing of VOQ-state cells in every VOQ test,
the class turns of the context reports, `csched_audit_session_traffic` and
the first cell after reset in `csched_seen_counts`), and a sixth by
`csched_wfq_pick_hold`, which holds picks past the lock limit and kills m005,
and a seventh by `csched_audit_step_other_source`, which kills m053. m035 is now caught by the reorder testbench's initialization check within
400 cycles instead of its watchdog.

The proofs of thirteen survivors pass (m007, m016, m022, m023, m045, m046, m048,
m054, m055, m056, m058, m083, m087) and two are waived with their reasons (m033, m037).
The proof of m055 reads the row RAM through a black box whose data ports
Yosys cuts to 14 of their 81 bits, so it says nothing about the upper row
bits (see `dv/mutants/README.rst`).
The proof of m042 (the spray's `turn_choice_q`) now gets through eqy's
partitioning in 33 s, but ABC's PDR does not decide the whole spray in 6 CPU
minutes, so it stays listed
as `eqy_m042` in `dv/tests/known_issues.txt` and `make mutants-ci` runs it
with a limit of 120 seconds and reports it without failing when it times out.
`dv/mutants/README.rst` gives the time of each proof. In the clean-clone CI
run at 9f6bde2, `make mutants-ci` killed 61 rows, proved 14 equivalent
(m007, m016, m022, m023, m045, m046, m048, m050, m054, m055, m056, m058, m083,
m087), left m033 and m037 waived and m042 undecided as listed. The six new proofs
took 1,038 s of eqy process time together, of which m055, m056 and m058 took
950 s. In the run of 57bab68 all 47 rows to be killed were killed.
Of the banks rows, m085, m086, m088, m089, m092 and m093 are killed by the
VOQ unit's tests, m090 by `voq_power_up` and m091 by `voq_announce_once`,
and m083 and m087 are proved equivalent with eqy. So is the VOQ row m050
(the packer's spacing flag), whose proof passes in 52 s run alone through
`dv/mutants/eqy.py`. m090 was missed because
every VOQ test started its flops at zero, so `voq_power_up` starts from
random flop and RAM contents. A survivor listed as `mut_<id>` in the known
issues, expecting `survived`, is reported by `make mutants-ci` without
failing it. The rows of
the dark-link rule and the quiet FAILED state (m075 to m077, m079, m080) are
killed by `link_tb_dark`, and those of the owner-queue expiry (m081, m082) by
`rob_owner_wrap` (`dv/mutants/run.py` with these ids and the banks rows, at
1abc712). In the run of `make mutants-ci` at 36af11f, 56 of the 61 rows run were
killed, m090 and m091 survived as listed, and m050 (the VOQ-state packer's
spacing flag), m053 and m054 (two rows of the audit) survived unlisted.
m053 lets a session step kill the ops of every other source at S2, and
`csched_audit_step_other_source` now kills it by sweeping another source's
deciding answer across the step. m054 clears a valid bit that `seen_q`
never stores, and its eqy proof passes. m094 is killed by
`voq_decision_rate` and m095 by `csched_audit_reports`. m050 is listed as equivalent
in `dv/mutants/survivors.txt`.
In the clean-clone run of `.ci/run` at f57e6ee, `make mutants-ci` decided
the 78 rows as follows: 61 killed, 13 proved equivalent with eqy (m007, m016,
m022, m023, m045, m046, m048, m054, m055, m056, m058, m083, m087), 2 waived
(m033, m037) and 2 not decided (m042 and m050, whose proofs are listed as
known issues). m065 left the table with the audit's shared generation check,
and its fault came back on that check as m096, which is killed.

## Reduced configuration for `make pnr`

The build has one set of sizes, held in the configuration struct `AlnCfgFull`
of `rtl/pkg/aln_pkg.sv`. Place and route uses `AlnCfgReduced`, selected by the
file list `rtl/aln_reduced.f` (define `ALN_REDUCED`): 4 cards, 2 ports, 8
classes, 4 links, 64-slot rings, a 512-cell reorder buffer in 4 banks and a
256-cell window. Only table sizes change, the wire format is the same.
`syn/config.mk` and `syn/constraint.sdc` hold the flow configuration.

The reduced top is 1.86 million cells after synthesis, and this machine
routes about 60,000 ASAP7 cells in 24 GB, so `make pnr` lays the design out
unit by unit: the link transmitter and receiver at full size, because every
link replicates them, and every other unit at the reduced configuration,
whole or, where it is still too large, as the blocks of its kept submodules.
The segmenter, the spray and the reassembly unit are built from a control
module and identical data slices, so one slice block stands for all slices.
`syn/README.rst` (Layout) lists every block with its cell count. `make pnr`
runs every block to its end, one at a time by default, and then prints a row for each
with setup and hold WNS at the slow (WC) and the fast (BC) corner, setup TNS
at WC, hold TNS at BC, cells, area, utilization, router DRC count and
unrouted nets. It fails when any block failed in the flow, is above the
60,000-cell limit after synthesis, has a missing report, negative slack at
either corner, a DRC violation or an unrouted net. The flow is found through
`FLOW_HOME` or `ORFS_FLOW`.

The layouts of this commit's blocks so far, each run with `make pnr
PNR_BLOCKS=BLOCK` on the commit named, with the flow settings of 637c4c2
(the 10 um macro halo) unless noted. Slack is at the slow (WC) and the fast
(BC) corner after extraction:

| Block | Commit | Stage reached | Setup WNS (WC) | Setup WNS (BC) | Hold WNS (WC) | Hold WNS (BC) | Cells | DRC | Unrouted |
| --- | --- | --- | --- | --- | --- | --- | --- | --- | --- |
| `aln_seg_control_reduced` | 2c30b7f | routed | +436 ps | +613 ps | +17 ps | +22 ps | 8,966 | 0 | 0 |
| `aln_reasm_control_reduced` | b752ecc | routed | +181 ps | +597 ps | +33 ps | +24 ps | 4,598 | 0 | 0 |
| `aln_voq_issue_reduced` | 045eb32 | routed | +392 ps | +587 ps | +24 ps | +18 ps | 3,615 | 0 | 0 |
| `aln_voq_sched_reduced` | 045eb32 | routed | +248 ps | +531 ps | +16 ps | +18 ps | 4,551 | 0 | 0 |
| `aln_voq_status_reduced` | 7557e8d | routed | +668 ps | +712 ps | +31 ps | +25 ps | 721 | 0 | 0 |
| `aln_csched_report_reduced` | 7557e8d | routed | +977 ps | +1,250 ps | +15 ps | +17 ps | 6,404 | 0 | 0 |
| `aln_rob_timeout_reduced` | 045eb32 | routed | +259 ps | +524 ps | +20 ps | +16 ps | 5,528 | 0 | 0 |
| `aln_reach_reduced` | 1192664 | routed (flow settings of 1192664, the block has no macros) | +902 ps | +1,243 ps | +48 ps | +32 ps | 1,231 | 0 | 0 |
| `aln_csr_timeouts_reduced` | 1192664 | routed with the 2 um macro halo of 1192664, not run with the 10 um halo | +1,066 ps | +1,271 ps | +38 ps | +27 ps | 2,925 | 0 | 0 |
| `aln_lrx` (full size) | 1192664 | global routing without overflow, detailed routing killed by the kernel's out-of-memory killer at 12.2 GB in its first iteration while other layouts ran | +10 ps on global-route wires | | +20 ps on global-route wires | | 59,300 placed | | |
| `aln_seg_slice_reduced` | 2c30b7f | global routing without overflow, detailed routing stopped in its first iteration (6,427 violations at 80%, 6.3 GB) to free memory for `aln_ltx` | +496 ps on global-route wires | | +23 ps on global-route wires | | 19,741 placed | | |
| `aln_reasm_slice_reduced` | b752ecc | global routing without overflow, detailed routing killed by the out-of-memory killer at 7.4 GB in its first iteration | +348 ps on global-route wires | | +24 ps on global-route wires | | | | |
| `aln_rob_hub_reduced` | 7557e8d | global routing without overflow, detailed routing aborted at its 11 GB memory cap (a core of 0.8% sized by 6,558 port bits) | +48 ps on global-route wires | | +21 ps on global-route wires | | | | |
| `aln_ltx` (full size) | 6e64180 | global routing without overflow (it converged in its extra iterations), detailed routing aborted at its memory cap with four threads, at 14 GB (peak 14.4 GB) and again at 20 GB (peak 20.6 GB), early in its first iteration; setup misses at three endpoints after global routing, the worst `lmgr_o.rescue_ecc_error`, a path from the ring macros through the SECDED decoders of a rescue read to the port | -203 ps on global-route wires | | +20 ps after the clock tree | | 58,668 after synthesis | | |
| `aln_csr_registers_reduced` | 637c4c2 | routed | +180 ps | +499 ps | +34 ps | +25 ps | 16,935 | 0 | 0 |
| `aln_spray_control_reduced` | 637c4c2 | routed | +88 ps | +448 ps | +25 ps | +20 ps | 5,242 | 0 | 0 |

Every block not in this table has not been laid out: the seven blocks above
the limit, which stop after synthesis, and the other submodule blocks of the
VOQ unit, the credit scheduler, the reorder unit, the spray and the register
block, and `aln_lmgr_reduced`. The run of `aln_ltx` was restarted after its
placement with the flow's metric reports skipped up to detailed routing
(`SKIP_REPORT_METRICS=1`), which took 30 minutes a stage at the machine's
load and changes no result. The gate-level reset check (`make gate-reset`)
passes on the synthesized `aln_ltx` of 6e64180 and on the routed
`aln_reach_reduced` and `aln_csr_timeouts_reduced` of 4d177d1. The reduced
top's synthesized netlist (1.86 million cells) has not passed a top-level
test, and no top-level test has been run on any synthesized netlist.


## Known issues

The known issues are listed in `dv/tests/known_issues.txt`, each with its
reason and, where a run checks it, the failure it must show (the failure
lines of a test's log or the outcome of a mutant proof). `make test` counts a
listed test as known only when its log shows exactly those lines, and an
entry of kind `none` (a budget on paper, a proof outside `make formal`)
excuses no failure. `dv/sim/FAILURES.md` holds the top-level cases. In short:

- **Layout** (`make pnr` fails). Seven blocks are above the 60,000-cell
  limit after the flow's synthesis even at the reduced configuration and
  stop there: `aln_voq_table` (178,614 cells), `aln_voq_state` (96,958),
  `aln_voq_slots` (70,557), `aln_csched_grant` (72,662), `aln_rob_merge`
  (88,634), `aln_rob_buffer` (174,097) and `aln_rob_window` (61,081). Each
  needs a split like that of the data path units. `aln_ltx` now passes
  global routing without overflow, but its detailed router went past 20 GB
  with four threads and was not run with fewer, and it misses setup by 203 ps on
  global-route wires at three endpoints, the worst `lmgr_o.rescue_ecc_error`:
  the double-error flag of a rescue read leaves for the port straight from
  the ring's 16 SECDED decoders. Registering it would move the flag a cycle
  after `rescue_valid`, as its slot, word and syndrome already are, and the
  link manager would have to take it there. That change was not made. The
  other blocks that have
  no routed result are listed with their stage in Reduced configuration,
  and the blocks not named there have not been laid out at all. The reduced
  top's synthesized netlist has not passed a top-level test.
- **Ring write register review.** RW-3 (a rescue read-out in FAILED can
  meet the null-cell rewrite of an uncorrectable slot when the PCS strobe
  stalls) is open. RW-1 does not occur, because the rewrite waits while its
  slot is read, from the cycle of the cell's first read. No test injects an
  uncorrectable ring error into a cell that replays at once, and the
  forwarding of an injected flip in word 0 is not exercised by any test.
- **Second null-cell rewrite.** Found by reading `aln_ltx`, not tested. A
  rewrite request that arrives while another rewrite still waits for a
  cycle without a spray write is dropped. That slot then keeps its damaged
  cell, which every replay sends with its CRC-32 inverted until the link
  retrains or fails and the rescue drops and counts it.
- **Head raised outside a command.** Found on paper, not tested. A command
  sized on the VOQ's copy from before a TM drop of the head packet outside a
  command can carry an allowance below the new head, and the TM protocol
  does not say what the TM does then. The issue stage drops a candidate only
  for a pending command, although the header comment of `aln_voq_issue`
  says it also does for a decision in flight.
- **Reorder unit testbench.** `rob_reorder_reduced`, which is not in the
  suite, fails with "context 30: unexpected E report 56" at cycle 52,605,
  the same on the RTL before the reorder unit's logic moved into
  `aln_rob_hub`. It was not analysed.

- **Small packets** (`sim_size_64` to `sim_size_256`). The VOQ unit
  decides in four banks, and at 95% of one packet a beat both ways the
  block carries 79% to 82% of the offer toward the fabric and 70% to 78%
  from it at 64 to 256 bytes (the test's own seed a size, `make coverage`
  at 745c20d). What limits these sizes is not established. The credit
  intake takes one grant entry a cycle while small packets bring about one
  grant each (design review VB-2). At 241 bytes the data and control cells
  need about 25.6 link words a cycle against 22.1, a ceiling of about 77%
  of the offer (VB-3). At 257 bytes the harness offers what the streams
  carry at two beats a packet (415.1 Gb/s), and both directions meet the
  target.
  The announcements after an adoption are paced to one every second cycle
  (VB-9), because at full rate their grants came back faster than the
  credit intake takes them, the merge dropped credit cells, and VOQs held
  their packets until the audit; the credit intake itself is unchanged.
- **Pool-byte audit limits** (`sim_loss_95`, `sim_loss_reports`,
  `sim_loss_restart`, `make sim-loss-long`). Two review findings are still
  open. The load on the audit's table at 241-byte packets and 95% load was
  not measured, so reports may still be dropped from its queue there (PB-4).
  The Timers rule for `REORDER_TIMEOUT` leaves out the wait of a rescued cell
  behind a full receive FIFO, so reorder can drop such a cell as late and
  count its packet lost, although the audit's aged release waits long enough
  that no byte leaves the pool twice (PB-5). The release bound assumes an
  egress that accepts packets freely and reports that arrive (PA-5), and for
  a context that keeps receiving it counts from the loss (PC-4). No test
  stalls the egress across a session step, which is the case of PC-1, and no
  make target sweeps the loss runs, whose extra seeds were run by hand. On
  seed 4111 the arguments of `sim_loss_95` fail, because the run does not
  drain within its 40,000 cycles. The pool is back at 0 by then and the only
  packet still waiting is the one that lost its cell, so the pool audit
  looks unlikely as the cause, but the failure was not analysed and was not
  run on the RTL before the audit change.
- **Review findings open.** R4-16 is fixed by the four decision banks, and
  of their review VB-2 (credit intake rate), VB-3 (control words at 241
  bytes) and VB-9 (credit bursts beyond the intake) are open, and VB-4 only
  in part (a destination with 16 entries waiting still holds the banks
  whose next entry goes to it). R7-1 (two second-bit links in one busy bank get about one pop in
  five cycles each, below the rate of four-word cells) leaves the lossless
  hold to the receiver's buffer, and R7-2 (recovery moves by hundreds of
  cycles with a few cycles of egress latency) to the link manager's budget.  SR-1, SR-3
  and SR-4 are fixed with the decision banks, and SR-2 in part: the control
  lane of the merge, one cell a cycle, is below the 1.05 control cells a
  cycle that `sim_size_64` brings.
- **Timing.** The reorder unit meets 425 MHz before placement by 46 ps as a
  whole at b787e83, with the seen counts in RAMs, before the expiry of owner
  requests in its dispatcher, which meets alone. `aln_voq` was not
  synthesized as a whole again after the pool-byte audit and the
  small-packet changes, only the audit's new modules and the VOQ unit's
  decision bank and packer alone. The
  packer (`aln_voq_state`) missed by 449 ps alone at ce796ac, from a bank's
  queue head through the placement of the four entries to a card's count.
  With a two-entry queue per bank at its input and a registered stale
  check it meets by 133 ps alone at ee8671b, its worst path now running
  from the card of the cell waiting in the RAMs (`build_card_q`) through
  the read choice to `report_read_o`. Its ports are timed with the port
  budget, so the figure inside the whole unit may differ. The
  reduced top's figure is of an older commit. Each unit's ports are assumed
  to be registered at both ends, so a path from one unit's port to another's
  is timed only in the whole-unit runs. Hold is reported only by the
  layouts, and only some blocks are routed (see Reduced configuration). The
  layouts take the hold of the register-file macros to be that of a library
  flop, a requirement on the macros, which do not exist yet, and
  time a block's ports as if its neighbours sat at the same clock insertion
  delay, so skew between blocks is left to chip-level timing.
- **CI time.** CI runs `make lint elab model formal coverage mutants-ci`,
  252 CPU minutes of this machine at 9f6bde2, 128 at 745c20d and 305 at f57e6ee (see CI
  time). That fits CI's 120 minutes only if the CI machine keeps the speed of
  its last runs, not on two cores like ours.
- **Coverage and proofs.** Toggle coverage is not collected. `make formal` proves the merge's
  head bound at two links only, and the reorder proof runs one bank with
  models of the dispatcher and the release engine, in which a pending
  timeout or skip is dispatched within 16 cycles. The dispatcher now
  enforces that bound (a request that waits 16 cycles expires and is judged
  again, `rob_owner_wrap`), but the proof was not rerun against the expiry
  beyond `make formal` itself. The receiver's proof covers its verdicts, and
  the order in which its cells leave toward the merge has no proof
  (`fv_lrx_order`) and is checked only by the assertion in simulation. Two
  mutant survivors are waived without a proof (m033, m037) and the proof
  of m042 does not finish (see Mutants). The expiry of owner requests was
  not reviewed on paper.
- **Detail words.** Every error class gives its detail word, but the
  credit-error, context-drop and dropped-control-cell details are checked only
  in the unit testbenches (the reorder unit's only for consistency with their
  events), no test reads the carried sequence of an Ack or Nak, and the
  spray's detail is that of the last drop of the cycle.
- **Test conditions.** The reorder-timeout and ring-injection interrupt runs
  use `REORDER_TIMEOUT` = 2,048, below the specification's minimum for safe
  timeouts, to keep them short (no link errs in them). The ECC runs check the
  syndrome only for being non-zero and find the damaged packet by counting.
  The injection hook of the rings is exercised only at the top level.
- **Receive FIFO.** The 256-word receive FIFO of each link (24 x 4 KB) has
  no ECC, unlike the reorder buffer and the replay rings, so a soft error in
  it reaches the egress as a wrong cell. An XOFF that the receiver decides
  in its last 30 or so cycles in UP may not leave before the link leaves UP,
  and the peer's cells after the next entry to UP can then overrun the FIFO
  (a replay, no loss). No test covers that case. During a burst of 64-byte
  cells on every link the merge takes 1.83 cells a cycle of its two, because
  a link that has sent XON gets new cells a round trip later
  (`rob_small_cells`, one seed).
- **Recovery budget.** The specification's recovery budget (Fabric and test
  conditions) has a bound in every row now. The merge's first data lane
  serves heads by age, so any data head is taken within 49 cycles however
  many links hold two cells, and held packets are released before the
  others, the longest wait first. With 9,216-byte packets the budget closes
  only for our cell after a kill (1,256 cycles). The FE's cell sums to
  1,523, a packet with no cell on the killed link to 1,419 and an error
  burst to 1,613, because packets that each become ready on one late cell
  bring more beats than the egress stream carries. With 1,500-byte packets
  both kill columns close (986 and 1,188) and the burst column stays 68
  over. The merge term assumes at most three cells ahead of the worst cell
  in its receive buffer, and an FE whose receiver hunts for alignment when
  our first fresh word arrives fails 36 to 168 cycles later than the
  budget's detection. A probation retrain on a clean link costs the far
  end's cells in flight about 904 cycles. The design review (Review of the
  merge and release order) gives the cases.
- **Error-burst recovery.** The four error-burst runs and all 16 seeds of
  `make sim-sweep-burst` meet the 1,275-cycle target (worst 1,064 cycles,
  burst-04, at 4d177d1), while the recovery budget on paper does not close
  for a burst (see Recovery budget).
- **Bring-up after initialization.** The links are held in DOWN until the
  initialization sweeps are done, so at power-up and after a reset every
  link comes up together and the peers' first VOQ-state cells overflow the
  credit intake (about 420 to 650 dropped in the size runs, each asked for
  again). `--require-control-kept` therefore counts drops from the open of
  the measure window. The peers keep spending credit of the old session for
  the whole initialization and those packets are lost (all of them
  allowed).
- **Review of the defect fixes.** TL-4 (a carry kept across a weight
  write), TL-5 (class bound with unused credit), TL-6 (L for heads longer
  than `NEED_CAP`) and the gain of TL-7 are open (design review, Review of
  the defect fixes), and TL-10 and TL-11 are stated without a test.
- **Copies on few links.** A copy ends early when the spray has taken none
  of its cells for 16 cycles, and with full cells and three other links that
  happens while those links are merely busy with the copy's own cells, each
  closed for about 20 cycles by one 256-byte cell. On `sim_copy_other_link`
  (reduced build, seed 2401) link 1's copy from cycle 3,122 ended early at
  3,206 this way, and its next cell waited one more HOLD_LIMIT, as the
  specification allows. So on the reduced build, or toward a destination
  reached by few links, the recovery budget's copy terms often do not hold.
  The 16 cycles were not derived from the time a busy link takes to reopen
  (up to about 41 cycles), and were not changed.
- **Copy review findings open.** CR-5 (the FE model drops its copies while
  its other link is not UP but still moves its copy mark) and CR-6 (copies of
  a retraining link that is the only one toward a destination are counted as
  unreachable drops) are open (design review, Review of the copy exclusion).
- **Placement and held-copy checks.** The placement check does not see when
  the other links of a destination are full, so it fails a copied cell that
  legally went back on its own link after 16 cycles of full links. A one-off
  reduced run at 50% load with an error burst on link 1 and 1e-4 cell errors
  (seed 2502, not a test) fails it at cycle 10,862 on link 2 this way, by all
  signs falsely (no assertion of the spray fired). The held-copy check cannot
  see a copy that ended early before it sent any cell again, counts the
  placements still due when a run ends as undecided in its summary instead
  of failing them, and does not allow for a copied cell that went back on
  its own link. Only `sim_copy_other_link` asks for the held-copy check.
- **Peer session hold-off.** The peer model remembers a session request
  that arrives during its hold-off and opens the session when the hold-off
  ends, where the specification drops the request. With traffic to cycle
  10,000 on seed 2301, `sim_copy_other_link`'s arguments stall for want of a
  delivery, and pass with the model changed as the specification says (a
  local run). The test stops its traffic at cycle 8,000, and the model is
  unchanged because the change reaches every run.
- **Pool claims.** A flow refused for pool room holds a claim, and the
  selection steers to it until it is granted. Review finding CS-4 is open: a
  source TM that drops a head packet outside a command and reports a larger
  head leaves the VOQ a balance that it can spend only after another grant.
  Nothing returns that balance, and with the smallest legal pool one such
  VOQ can keep the room below a claim for good (design review, Review of the
  claim steering). Mending it takes a change of the source rules in the VOQ
  unit. The claim tests of the selection testbench (`csched_wfq_claim_*`)
  pass with the steer turned off as well, because that testbench's timing
  lets the claimant in between the others' picks, so the stall itself is
  shown only by the credit scheduler testbench and the top-level runs.
  `sim_pool_claim` starts card 2 at a cycle taken from a sweep of start
  cycles on f5d32c6 that stalled, and a change of the harness's timing can
  move the stretch in which the old design stalls.
- **Grant rate of one port.** A granted port stays locked until its class
  choice counts the grant, so one port gets at most one grant every 21
  cycles and reaches 100 Gb/s only with grants of 618 bytes or more on
  average. Sixteen busy ports reach the total of one grant every second
  cycle, eleven reach 0.44 (a probe of the selection testbench).
- **Spray balance check.** With the real status delay in its model,
  `spray_basic` checks equal links within 25% of their mean and a slow link
  below every equal link. The 25% is a coarse bound, not derived (the worst
  of 18 seeds was about 16%).
- **Timing of the changed units.** Alone, `aln_csched_class` misses by
  149 ps with the refund carry and `aln_voq_decide` by 247 ps with the
  retirement seen across an adoption, both on port-to-port paths
  whose inputs get two thirds of the period in a unit run. As a whole,
  `aln_csched` meets by 402 ps (311a850), `aln_spray` by 205 ps
  (b69eaf9) and `aln_voq` by 2 ps (c52fea6). The VOQ unit's margin is thin,
  and placement has not been tried on it.
- **Targets over seeds.** The kill target sweep passes on all 8 seeds,
  the worst at 683 cycles (seed 9405, `make sim-sweep-target-kill` at 4d177d1). The
  recovery target holds on these seeds, not by construction (see Recovery
  budget). The weighted share meets its target on
  all 8 seeds since the harness takes it from each source's delivery rate.
  Counting the bytes inside the window made the figure depend on where the
  window's edges fall in a weight-1 source's grants, and missed on 4 of 8
  seeds at 256-byte packets. The weight-4 source with the highest number,
  which loses every tie, is the worst on most seeds, at 2.61% below its
  share on share-03 with 256-byte packets.
