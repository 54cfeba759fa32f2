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
  and is rescued, framing and relock, bring-up with training ids, retrain on
  rollover or on an error-rate threshold (`ERR_WINDOW`, `ERR_THRESHOLD`),
  failure of a link that reaches the threshold again within one window of a
  retrain, a hold limit that copies the cells a link keeps too long to other
  links (and retrains a link on probation after a failure), a copy of the
  waiting cells at every retrain, flap damping (`DAMP_*`), and rescue of a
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
  need-sized grants from a reservation pool whose size can be written at any time, the credit audit,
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

## Build and test

The test command, run by CI, is

    make lint elab model formal coverage mutants-ci

`make coverage` runs `make test` on instrumented builds, so in CI it is the
test run as well as the coverage figure, and `make mutants-ci` takes the
unmutated outcome of each unit test from that run.

| Target | What it runs |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the full and the reduced build |
| `make elab` | Yosys reads both builds and fails on a latch, loop, undriven or multiply driven net |
| `make formal` | SymbiYosys proofs of the FIFO, the round-robin arbiter and the SECDED code |
| `make test` | every unit and top-level test in `dv/*/tests.mk`, in parallel, closing with `N passed, N failed` |
| `make coverage` | `make test` with `COVERAGE=1`, then line, branch and cover point figures (see Coverage) |
| `make mutants-ci` | every row of the mutant table, and eqy proofs of the rows listed as equivalent (see Mutants) |
| `make sim` | builds the top-level harness `obj_dir/aln_sim` |
| `make sim-target`, `make sim-target-kill` | the 200,000-cycle target runs, outside CI |
| `make -j3 sim-sizes-long`, `make sim-loss-long` | the packet-size sweep over 200,000 cycles a size, and fabric losses for 100,000 cycles, outside CI |
| `make sim-sweep-recovery` | the kill run over 40,000 cycles and the error burst on 16 named seeds each, outside CI |
| `make sim-sweep-targets` | `make sim-target`, `make sim-target-kill` and the weighted-share run on 8 named seeds each, outside CI |
| `make synth` | synthesis and pre-placement timing of every unit on ASAP7, outside CI (`syn/README.rst`) |
| `make mutants` | every row of `dv/mutants/mutants.tsv` including the listed survivors, outside CI |
| `make mutants-eqy` | the eqy proofs alone |
| `make link-planted` | each link-protocol counterexample test against a copy of the RTL without its fix, outside CI |
| `make model` | the Murphi models of the link protocol with rumur |
| `make formal` | SymbiYosys proofs of the library units, the reservation pool, the link transmitter and the link receiver |

The CI run must stay well under 120 minutes on two cores. The pieces were
timed in one run of 57bab68 on the 8-core machine, with other jobs running
beside it (user and system time; the mutant run also ran the unmutated unit
tests, which CI takes from the coverage run instead):

| Target | CPU time | Wall time on 8 cores |
| --- | --- | --- |
| `make lint elab model` | 640 s, with the package installation | 9.3 minutes |
| `make formal` | 40 s | under a minute |
| `make coverage` | 5,060 s, 188 tests on instrumented builds | 16.6 minutes |
| `make mutants-ci` | 3,260 s, 47 rows killed and the eqy proofs | 16.3 minutes |

That is about 9,000 CPU seconds. Lint, elab and the models run mostly on one
core, so two cores would take about 80 minutes and eight about 40.

Tools: Verilator 5 with `verilator_coverage`, slang, Yosys with
`read_slang`, SymbiYosys and eqy with the ABC engine, git, Python 3, a C++17
compiler and zlib (Debian package zlib1g-dev); the mutant runs use ccache
when it is installed; `make synth` also needs OpenROAD and the ASAP7
platform of the OpenROAD flow; `make model` needs rumur. `.ci/run` installs
the Debian packages it needs and checks that the other tools are there.
`JOBS` sets the parallel Verilator and compiler jobs and `TEST_JOBS` the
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
(traffic, resets, backpressure, the weighted-share target), `dv/sim_link`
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
the unit testbenches, which drive the unit alone. Every test named passed
at dbaf1b9, the RTL of this commit less the last changes of the pool-byte
audit. The figures of the link runs, the error bursts, the size sweep, the
recovery sweeps (`make sim-sweep-kill`, `make sim-sweep-burst`) and the two
target runs were read from that run; other rows keep the figures of the
commit at which they were last read. The sweeps of the target runs and of the
weighted share (`make sim-sweep-targets`) are of the RTL of 25ebbdb, before
the hold limit, with the fabric model as it was before its copies and
probation.

| Quantity | Target | Measured | Test |
| --- | --- | --- | --- |
| Link throughput, full cells, no errors | 99% of strobe rate less alignment | 99.16% | `link_tb_throughput` |
| VOQ table, depth reports on one VOQ | one a cycle | 0.998 a cycle, 2.04 table operations a cycle in all | `voq_table_rate` |
| Reorder unit accept and release, full cells | two in, 1.9 out a cycle | 2.000 in, 1.998 out | `rob_reorder` |
| Every reorder-buffer cell usable with egress held | all 4,096 cells taken, no timeout | 4,096 taken, no timeout | `rob_full_buffer` |
| Longest wait of a link head at the egress merge | bound of 243 cycles | 74 cycles | `rob_link_hold` |
| Heads of the merge alone with the link in turn going first and busy banks | second-bit heads within 9 cycles and one pop in 10, any head within 243 | 7 cycles, 8 between pops, 130 cycles | `rob_merge_bound` |
| Data cells the merge takes a cycle, bank blocks in 46 to 74% of cycles, two or more links urgent | at or above the rate before the bank blocks were registered | 0.97 to 1.93 a cycle over six mixes, each at or above the lowest rate of four traffic seeds measured at d0e696f, before the change; over the same seeds the lowest rate after the change is 0.06% and 0.35% below that in two mixes, one of which fills the buffer | `rob_merge_rate` |
| Receive FIFO with the head held, four-word cells at the link rate, F = 100 with lost XOFF words and F = 157 | no overrun, no Nak, nothing lost | none in 42 runs each (21 seeds, endpoint and RTL far end); at most 208 and 228 words of waiting cells of 256, against 252 and 256 derived | `link_tb_xoff_f100`, `link_tb_xoff_f157` |
| 64-byte packets on all 24 links at the link rate, link ends honouring XOFF | no overrun | 6,840 cells, no overrun, 1.87 merged a cycle, at most 135 words waiting in a FIFO (one seed) | `rob_small_cells` |
| 64-byte packets from every peer with the reorder buffer full, every link held with XOFF | no overrun Nak toward fabric elements that honour XOFF | 0 overruns and 0 overrun Naks on all 24 links (612 before the receive FIFO) | `sim_xoff_fill` |
| Reassembly output | one beat a cycle | 1.000 beats a cycle | `reasm_stream` |
| Four peers, 9,216-byte packets, one 100 Gb/s port | at least 97% | 100.3% (unit), 100.2 Gb/s by hand at the top level | `csched_wfq_refund` |
| Weighted shares of 16 sources into one port | within 3% of the weighted share | worst 2.50% | `sim_wfq_share` |
| Same on 8 seeds | within 3% of the weighted share | not met: worst 4.53% (seed 9501), 4 of 8 seeds over 3%, each time a weight-1 source one 2,048-byte grant off | `make sim-sweep-share` |
| Four peers, 9,216-byte packets into one port, pool cut to 32 KB | port at 50 Gb/s or more | 99.1 Gb/s | `sim_pool_9216` |
| Both directions, 95% load, all peers | no loss, no duplicate | 2,084 of 2,084 packets, 100.0% both ways, no Nak on a clean link | `sim_both_95` |
| Ingress only, 95%, 1e-4 cell errors, link 7 killed | 99.5% goodput, 1,275-cycle recovery | 100.0%, 404 cycles | `sim_ingress_95` |
| Goodput at 95% load both ways, 1e-4 cell errors, all peers, 200,000 cycles | 99.5% of the offer, no loss or duplicate | 100.000% ingress (760.0 Gb/s offered), 100.000% egress (770.3 Gb/s offered), 18,639 of 18,639 packets, no packet lost or duplicated; copies after single errors give context duplicates, which are dropped (specification, Hold limit and copies); the same again with the four decision banks of the VOQ unit | `make sim-target` |
| Same with link 7 killed at cycle 20,000 | 1,275-cycle recovery, no loss or duplicate | 100.000% both ways, no packet lost or duplicated, longest stall of a busy context 947 cycles | `make sim-target-kill` |
| Goodput target run on 8 seeds | 99.5% of the offer | worst 100.000% of both directions, every seed passes, on the RTL before the hold limit | `make sim-sweep-target` |
| Kill target run on 8 seeds | 1,275-cycle recovery, 99.5% goodput | not met on the RTL before the hold limit: worst 1,388 cycles (seed 9407), the other seven 580 to 1,215; goodput 100.000% on every seed; not run since | `make sim-sweep-target-kill` |
| 241-byte packets at 95%, all peers | 99.5% goodput | 100.000% ingress (760.0 Gb/s offered), 100.000% egress (772.3 Gb/s offered), no VOQ-state cell dropped, drained; goodput counts what the drain delivers, and the throughput inside the window is far lower (`sim_size_241` below) | `sim_241_95` |
| 1e-4 of the data cells toward us lost in the fabric for 30,000 cycles at 95% both ways, then idle | every packet with a lost cell declared lost, nothing else lost or duplicated, pool back at `POOL_BYTES` within the release bound | 5, 3 and 3 cells lost, all their packets declared lost, `POOL_HELD` 0 from 10,693, 15,626 and 15,430 cycles after the last loss, the second run with every tenth VOQ-state cell toward us dropped, the third with card 9's source restarted | `sim_loss_95`, `sim_loss_reports`, `sim_loss_restart` |
| Link killed in each direction, in a replay, returned, flapping, XOFF held, at 95% both ways | 1,275-cycle recovery, no loss or duplicate | longest wait 500 to 1,077 cycles (kill both ways 885, in 874, out 518, in a replay 1,077, return 1,015, flap 500, XOFF hold 593) | `sim_link_kill_*`, `sim_link_return`, `sim_link_flap`, `sim_link_xoff` |
| Interrupt after its cause, at the ports | within the testbench's bound after the cause (16 cycles, the timeout 771), since the specification gives no latency | link failure 325 cycles after the last alignment word (`ALIGN_LOSS` 320), suppression one cycle later, error-rate retrain 4 cycles after the fourth bad cell, reorder timeout 2,235 cycles after the last cell (`REORDER_TIMEOUT` 2,048) | `sim_irq_link_kill`, `sim_irq_damping`, `sim_irq_retrain`, `sim_irq_reorder_timeout` |
| Seven links killed 1,500 cycles apart | 1,275-cycle recovery, no loss or duplicate | 693 cycles | `sim_link_kill_series` |
| The kill of `make sim-target-kill` over 40,000 cycles, 16 named seeds | 1,275-cycle recovery on every seed | every seed passes, 487 to 1,071 cycles (worst kill-13) | `make sim-sweep-kill` |
| Error burst on one link, retrained by error rate | 1,275-cycle recovery, no loss or duplicate | 781 cycles on seed 2108, 894, 1,175 and 1,126 on seeds 2203, 2204 and 2206, no loss or duplicate | `sim_link_err_burst`, `sim_link_err_burst_2203`, `_2204`, `_2206` |
| The error burst of `sim_link_err_burst` on 16 named seeds | 1,275-cycle recovery on every seed | every seed passes, 733 to 1,231 cycles (worst burst-08) | `make sim-sweep-burst` |
| Murphi message model (three parts) | finish within 5 minutes, no error | 3,249,125 states, 168 s, no error | `make model` |
| Murphi pipeline model | finish within 5 minutes, no error | 141,610 states, 50 s, no error | `make model` |
| Pool-byte audit, lost, repeated and late reports over eight contexts (unit) | every lost byte released once, never before reorder has passed its cell | 14 releases, all lost bytes back, share exact, 185 reports of which 45 lost, 42 repeated and 22 late | `csched_audit_reports` |

The packet-size sweep offers packets of one size from every peer toward us
and from us toward every peer at 95% of the lesser of 800 Gb/s and one packet
a beat (425 million packets a second), with 1e-4 cell errors on every link.
Goodput counts the bytes of the packets created in the window that are
delivered by the end of the run, drain included. Throughput is the offered
rate less the growth of the backlog over the window (`dv/sim/README.rst`,
Measures), so it shows whether the block keeps up. The target for both is
99.5%, with no loss or duplicate, no Nak or overrun on a clean link and no
control cell dropped. Each size is its own test, over a 16,600-cycle window:

| Size (bytes) | Offered each way | Goodput in, out | Throughput in, out | Other findings | Test |
| --- | --- | --- | --- | --- | --- |
| 64 | 206.7, 210.2 Gb/s | 100.000%, 100.000% | 80.9%, 77.1% | with the four decision banks, 71.3% toward the fabric before | `sim_size_64` (known issue) |
| 65 | 209.9, 213.4 Gb/s | 100.000%, 100.000% | 71.0%, 73.9% | | `sim_size_65` (known issue) |
| 127 | 410.2, 416.9 Gb/s | 100.000%, 100.000% | 69.5%, 76.9% | | `sim_size_127` (known issue) |
| 128 | 413.4, 418.6 Gb/s | 100.000%, 100.000% | 69.7%, 76.7% | 6 VOQ-state cells dropped at the scheduler input | `sim_size_128` (known issue) |
| 240 | 760.0, 772.2 Gb/s | 100.000%, 100.000% | 62.7%, 74.4% | | `sim_size_240` (known issue) |
| 241 | 760.0, 772.7 Gb/s | 100.000%, 100.000% | 81.2%, 76.9% | with the four decision banks, none dropped at the scheduler input; 62.0% toward the fabric and 4 VOQ-state cells dropped before | `sim_size_241` (known issue) |
| 256 | 760.0, 771.1 Gb/s | 100.000%, 100.000% | 63.7%, 73.8% | | `sim_size_256` (known issue) |
| 257 | 760.0, 771.3 Gb/s | 100.000%, 100.000% | 54.1%, 56.6% | a 257-byte packet takes two beats, so the streams carry at most 437 Gb/s | `sim_size_257` (known issue) |
| 1,500 | 759.7, 774.2 Gb/s | 100.000%, 100.000% | 101.4%, 100.0% | | `sim_size_1500` |
| 9,216 | 760.0, 782.7 Gb/s | 100.000%, 100.000% | 100.2%, 100.0% | | `sim_size_9216` |

No size showed a Nak or an overrun on a clean link, a loss or a duplicate.
Each figure is from one seed. The rows of 64 and 241 bytes were measured
again with the four decision banks of the VOQ unit, and the other rows at
commit 610f501, before the receive FIFO. With it, 64 bytes gave 69.4% and 77.6%, and 241 bytes 55.8% and 77.1%
with 7 VOQ-state cells dropped. The runs of 64 to 257 bytes reach 100%
goodput only because the backlog they build in the window is delivered in
the drain.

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
| `aln_reasm` | flat | 20f6c41 | +811 ps | 0 | 117,605 | 14,997 |
| `aln_csr` | flat | 20f6c41 | +753 ps | 0 | 94,146 | 16,489 |
| `aln_seg` | flat | b3ea1cc | +832 ps | 0 | 70,311 | 10,140 |
| `aln_lrx` | flat | 9498458 | +193 ps | 0 | 51,433 | 7,754 |
| `aln_ltx` | flat | e51b625 | +63 ps | 0 | 41,096 | 5,525 |
| `aln_lmgr` | flat | d5d8e53 | +165 ps | 0 | 102,812 | 13,862 |
| `aln_spray` | flat | f366f10 | +297 ps | 0 | 244,130 | 33,566 |
| `aln_csched` | flat | f366f10 | +436 ps | 0 | 1,124,563 | 127,308 |
| `aln_voq` | split | 45230af | +139 ps | 0 | 908,369 | 112,536 |
| `aln_csched_audit` (alone) | flat | 04de9b2 | +431 ps | 0 | 7,460 | 1,190 |
| `aln_voq_report` (alone) | flat | 04de9b2 | +752 ps | 0 | 5,335 | 773 |
| `aln_voq_decide` (alone, one decision bank) | flat | fc59599 | +117 ps | 0 | 45,589 | 6,215 |
| `aln_voq_state` (alone, VOQ-state packer) | flat | ee8671b | +133 ps | 0 | 71,744 | 9,532 |
| `aln_rob_seen` (alone) | flat | 06ec7de | +176 ps | 0 | 789,648 | 76,754 |
| `aln_rob` | hierarchical | 6aae4fc | +104 ps | 0 | 982,749 | 113,040 |
| `aln_rob_buffer` (alone) | flat | a7393b8 | +304 ps | 0 | 378,723 | 39,735 |
| `aln_rob_merge` (alone) | flat | 029262e | +297 ps | 0 | 211,099 | 26,527 |
| `aln_top_reduced` | flat | f366f10 | +43 ps | 0 | 1,862,188 | 235,189 |

The link transmitter and manager meet since their events, detail words and
counter pulses leave through registers (one cycle later at the registers,
as the specification now states). The whole `aln_voq` meets with its worst
path on the segmenter's old-command query (`seg_old_voq_i` to `seg_old_o`).

The reorder unit meets as a whole at 6aae4fc, hierarchical, by 104 ps, on
the path from the buffer's registered code word through the SECDED decode to
the release stage's byte count. It missed by 1,032 ps at 0041ac2 from a
timeout stamp RAM through the dispatcher and both data-lane arbiters of the
merge. The merge now registers the dispatcher's bank blocks (the dispatcher
decides three cycles ahead), the timeout sweep compares stamps a stage before
it judges, and the buffer registers its read data before the decode and its
slot pointer before the context banks. The merge alone was not run at HEAD.
Its synthesized logic is that of 029262e, the commit of its row, because only
assertions were added to it since.
The buffer alone meets by 304 ps at a7393b8, whose RTL is that of 6aae4fc
(it missed by 72 ps before, on its SECDED flags and the second lane's
allocation). `aln_csched` and `aln_spray` were not run
again after their detail-word registers. The reduced top (`aln_top_reduced`)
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
through the configuration struct or module parameters, and every proof is
unbounded. A proof without an answer (time-out or unknown) fails the target.
The whole target took 38 s of CPU on the last run.

| Proof | Unit and size | Engine | Property |
| --- | --- | --- | --- |
| `fv_fifo` | `aln_fifo`, 4 entries of 8 bits | PDR | order, count, valid and ready against a reference queue, flush |
| `fv_rr_arb` | `aln_rr_arb`, 5 requesters | PDR | one-hot grant to a requester only, grant whenever a request is up, index matches, a waiting requester sees at most 4 grants to others |
| `fv_secded32`, `fv_secded64` | `aln_secded_enc` and `aln_secded_dec`, 32 and 64 data bits | PDR | no error, any single flipped code bit corrected and flagged, any two flagged as uncorrectable |
| `fv_pool` | `aln_csched_pool`, 4 sources and 4 entry lanes, any pool size | k-induction, depth 6 | the bytes held (`held_o`, read as `POOL_HELD`) are the sum of the shares, and no share holds more than was charged to it since it was last cleared, so none goes below zero |
| `fv_ltx` | `aln_ltx`, 8 ring slots, 12-bit sequences | k-induction, depth 8 | apart from a fresh bring-up, ACKD_SEQ moves only to the sequence of the Ack or Nak just received, so no slot is freed that is not acknowledged, and only forward inside the sent range |
| `fv_lrx` | `aln_lrx`, four held cells and a receive FIFO of 32 words | k-induction, depth 10 | every verdict that advances NEXT_RCV_SEQ (a cell passed up, a malformed or a null cell) carries NEXT_RCV_SEQ, and the sequence reported to the link manager follows those verdicts, under any words from the wire |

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

Each property is also a concurrent assertion at the end of its module
(`aln_csched_pool`, `aln_ltx_retry`, `aln_lrx`), so every simulation with
that module checks it. The assertions of `aln_lrx` also check that cells
leave toward the merge in the order they were passed up, through a queue of
the sequences passed up.

Every proof was run once against a copy of the RTL with a planted bug, a
deliberate test bug listed in `dv/formal/planted.tsv` and applied under
`build/` by `make formal-planted`. Each gave a counterexample:

| Proof | Planted bug | Counterexample |
| --- | --- | --- |
| `fv_pool` | the share update no longer stops at zero | a share above its charges, step 5 |
| `fv_ltx` | an Ack is taken in range up to the written pointer, not the highest cell sent | ACKD_SEQ beyond the sent range, step 4 |
| `fv_lrx` | a cell one behind NEXT_RCV_SEQ counts as in order | a verdict out of sequence, step 7 |

The merge's head bound has a wrapper, `fv_merge`, but no answer yet, so it is
left out of `make formal` and runs alone as `make formal-fv_merge`. It takes
`aln_rob_merge` at 4 links with the buffer's lanes open, bank blocks never
in two cycles in a row, and each link modelled as a receiver of four held
cells that completes at most one cell every fourth cycle (a cell is at least
four words). It requires every head to be popped within 4 x 10 + 3 = 43
cycles of its first offer, the specification's bound of 243 cycles at 24
links scaled by its ten cycles a link. Only the header word of a head is
held until its pop, the other words are free. PDR stopped gaining at frame
31 and was ended after 8 minutes without an answer. A bounded run of 56
cycles from reset, with whole cells held until their pop, found no violation
in 17 minutes, but it covers only heads offered in the first cycles after
reset, so the bound is not proved. Watching only data heads, whose bound
the link in turn gives, PDR reached frame 43 in 12 minutes without an answer.
Without the receiver model, with heads that come back faster than the wire
allows, PDR found a control head on link 0 passed over for 44 cycles while
links 1 to 3 kept control heads and link 1 its second bit, because the
control lane serves second-bit links first and its round-robin pointer then
always lands past link 0.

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

Measured by `make coverage` at 57bab68 over 188 unit and top-level tests
(the two merge tests of the reorder unit were added to the counts from a
run of the next commit, which makes them write their data): 5,622 of 5,653
lines (99.5%) and 6,397 of 6,461 branches (99.0%), with 75 lines and 88
branches excluded. 58 of the 62 cover points are hit. Not hit are
`RING_ECC_CORRECTED`, `TM_ERROR` and `CONTROL_DROPPED` raised inside the
whole block, and a link going from ALIGN to FAILED. Each of the four is
listed in `dv/tests/known_issues.txt` with its reason, and the target reports
a listed cover point that is not hit without failing, as `make test` does for
a listed test.

## Mutants

A mutant is a deliberate test bug: one line of a unit's RTL changed in a copy
of the tree, which that unit's own tests must catch. `dv/mutants/mutants.tsv`
is drawn by `dv/mutants/draw.py` with a fixed seed and committed before any
run, and `dv/mutants/survivors.txt` gives each survivor with its reason. Each
row names the commit its line refers to, and the runner follows the line
through later changes. A row whose text has left the RTL leaves the table with
a note (three rows so far). A stale row, a mutant that does not build, a
time-out or a unit whose unmutated tests fail makes the target fail.

The table holds 70 rows over 14 units (the pool-byte audit adds audit,
report and seen, and the VOQ decision banks add banks, m064 to m074 without
m065), and `make mutants-ci` runs every row in CI: the listed
survivors are proved equivalent with eqy (`dv/mutants/eqy`), and every other
row must be killed by its unit's tests. `dv/mutants/README.rst` describes the
runner and the proofs. Five test gaps found this way were closed by new
checks (`rob_drop_burst`, the spacing of VOQ-state cells in every VOQ test,
the class turns of the context reports, `csched_audit_session_traffic` and
the first cell after reset in `csched_seen_counts`), and a sixth by
`csched_wfq_pick_hold`, which holds picks past the lock limit and kills m005.
m035 is now caught by the reorder testbench's initialization check within
400 cycles instead of its watchdog.

The proofs of four survivors pass (m016, m022, m023, m045) and two
survivors are waived with their reasons (m033, m037). The proofs of m007,
m042, m046 and m048 do not pass yet, and m055, m056 and m058 (the audit's
rows) have no eqy config. These seven are listed in
`dv/tests/known_issues.txt` (`eqy_m007` and so on), so `make mutants-ci`
still runs each listed proof, with a limit of 120 seconds, and reports it
without failing (`dv/mutants/README.rst` gives the state of each). In the
run of 57bab68 all 47 rows to be killed were killed. Of the banks rows, m066 is killed by
`voq_decision_rate`, m064 is equivalent by reading (listed, no eqy config),
and m067 (the bank's queue held one entry earlier) and m068 (the quantum
mask of the entry trigger set to all ones) survive, so `make mutants-ci`
fails on them until tests check that a bank's queue fills and that a need
change inside one quantum count queues no entry. m069 to m074 were not run.

## Reduced configuration for `make pnr`

The build has one set of sizes, held in the configuration struct `AlnCfgFull`
of `rtl/pkg/aln_pkg.sv`. Place and route uses `AlnCfgReduced`, selected by the
file list `rtl/aln_reduced.f` (define `ALN_REDUCED`): 4 cards, 2 ports, 8
classes, 4 links, 64-slot rings, a 512-cell reorder buffer in 4 banks and a
256-cell window. Only table sizes change, the wire format is the same.
`syn/config.mk` and `syn/constraint.sdc` hold the flow configuration.

The reduced top is 1.86 million cells after synthesis, and this machine
routes about 60,000 ASAP7 cells in 24 GB, so `make pnr` lays the design out
block by block: the link transmitter and receiver at full size, because every
link replicates them, and every other unit at the reduced configuration,
split into its kept submodules where it is still above 40,000 cells
(`syn/README.rst`, Layout, gives the cell counts and the choice). The flow is
found through `FLOW_HOME` or `ORFS_FLOW`, and `make pnr-report` prints setup
WNS and TNS at the slow corner, hold WNS at the fast corner, cells, area,
utilization, router DRC count and unrouted nets for each block, failing on a
missing report. The layouts run so far:

| Block | Commit | Stage reached | Setup WNS (WC) | Hold WNS (BC) | Cells | DRC | Unrouted |
| --- | --- | --- | --- | --- | --- | --- | --- |
| `aln_reach_reduced` | 7ee6dc7 | routed | +948 ps | +16 ps | 1,546 | 0 | 0 |
| `aln_ltx` (full size) | 7ee6dc7 | clock tree synthesis failed: hold repair reached the flow's buffer limit after 15,697 hold buffers, with -863 ps of setup slack at the write data of the ring macros | | | 46,151 after synthesis | | |
| `aln_csr_*_reduced` tables | 9accd56 | macro placement failed (no valid tiling of the pin-sized core) | | | 1,792 to 13,914 after synthesis | | |

These are first attempts. The receiver at full size was started on a commit
before its receive FIFO and stopped, and the other units have no layout.
The gate-level reset check (`make gate-reset`) passes on the routed
`aln_reach_reduced` and on the synthesized `aln_ltx` netlist. No top-level
test has been run on a synthesized netlist.

## Known issues

The failing tests, with the reason for each, are listed in
`dv/tests/known_issues.txt`; `make test` runs them and reports them without
failing. `dv/sim/FAILURES.md` holds the top-level cases. In short:

- **Small packets** (`sim_size_64` to `sim_size_257`). The VOQ unit now
  decides in four banks, and at 95% of one packet a beat both ways the
  block carries 80.9% of the offer toward the fabric at 64 bytes and 81.2%
  at 241 bytes (71.3% and 62.0% with one decision pipeline), and 77.1% and
  76.9% from it (one seed a size; the other sizes were not run again). What
  limits 64 bytes now is not established. The credit intake takes one grant
  entry a cycle while small packets bring about one grant each (design
  review VB-2), and the peers of the harness still send no VOQ-state entry
  for a change of ``received`` alone, so the flows toward us can wait for
  the refresh sweep. At 241 bytes the data and control cells need about
  25.6 link words a cycle against 22.1, a ceiling of about 77% of the offer
  (VB-3). At 257 bytes the target itself is above what the streams carry.
  The announcements after an adoption are paced to one every second cycle
  (VB-9), because at full rate their grants came back faster than the
  credit intake takes them, the merge dropped credit cells, and VOQs held
  their packets until the audit; the credit intake itself is unchanged.
- **Pool-byte audit limits** (`sim_loss_95`, `sim_loss_reports`,
  `sim_loss_restart`). The audit releases the bytes of a lost data cell
  only at a moment when its context holds no cell, so a context that never
  empties keeps them until it does, and a context that met an uncorrectable
  reorder-buffer error releases nothing more until its next session. The
  top-level loss runs cover 30,000 cycles of losses on one seed each. The
  reorder unit's seen counts (`aln_rob_seen`) sit in flops with three
  dynamically indexed writes a cycle, which map to about 790,000 cells,
  nearly as many as the rest of the reorder unit, although they meet
  425 MHz alone (synthesis table, of the code before the lanes' pair of
  one context was added). They must move to RAMs (one
  table per accept lane and one for releases, each with a copy for the
  answers, and the answers delayed by three cycles so that every cell
  accepted before E moved is counted) before the unit is synthesized whole.
  Of the findings on the changed audit (design review, pool-byte audit
  changes), PA-1 (a late rescued cell after an aged start at the smallest
  legal reorder timeout), PA-3, PA-4, PA-5, PA-7, PA-8 and PA-10 are open,
  and PA-2 is fixed only inside the scheduler, since queries and answers
  carry no generation between the units.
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
- **Timing.** The reorder unit meets 425 MHz before placement by 104 ps as a
  whole at 6aae4fc, before the pool-byte audit's seen counts were added to
  it, and the unit with them has not been synthesized (see the audit
  bullet). `aln_voq` and `aln_csched` were not synthesized again after the
  pool-byte audit and the small-packet changes, only the audit's new
  modules and the VOQ unit's decision bank and packer alone. The
  packer (`aln_voq_state`) missed by 449 ps alone at ce796ac, from a bank's
  queue head through the placement of the four entries to a card's count.
  With a two-entry queue per bank at its input and a registered stale
  check it meets by 133 ps alone at ee8671b, its worst path now running
  from the card of the cell waiting in the RAMs (`build_card_q`) through
  the read choice to `report_read_o`. Its ports are timed with the port
  budget, so the figure inside the whole unit may differ. `aln_spray` was
  not synthesized again after its detail-word registers. The
  reduced top's figure is of an older commit. Each unit's ports are assumed
  to be registered at both ends, so a path from one unit's port to another's
  is timed only in the whole-unit runs. Hold is reported only by the
  layouts, and only one block is routed (see Reduced configuration).
- **Coverage and proofs.** Four cover points of the test plan are hit by
  no test (`RING_ECC_CORRECTED`, `TM_ERROR` and `CONTROL_DROPPED` raised
  inside the whole block, and a link leaving ALIGN for FAILED; see
  Coverage). Toggle coverage is not collected. `make formal` has no proof
  yet that a reorder context releases each sequence once and in order, nor
  of the merge's head bound (see Formal proofs). The receiver's proof covers
  its verdicts, and the order in which its cells leave toward the merge is
  checked only by the assertion in simulation. Two mutant survivors are
  waived without a proof (m033, m037), and seven more have no passing eqy
  proof yet (see Mutants).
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
  cells on every link the merge takes 1.87 cells a cycle of its two, because
  a link that has sent XON gets new cells a round trip later
  (`rob_small_cells`, one seed).
- **Recovery budget.** The specification's recovery budget (Fabric and test
  conditions) sums to 1,152 cycles for a kill and 1,264 for an error burst,
  11 below the target, and it does not cover four cases: the merge with more
  than two links holding two cells, the release of packets that became ready
  while a held one waited, a rescued cell corrupted on its new path, and an
  FE sending into a dark link until its alignment loss. The probation rule
  (a held cell retrains a link within one window after a failure) was added
  after the paper review of the budget and has not been reviewed.
- **Error-burst recovery.** The four error-burst runs and the 16 seeds of
  `make sim-sweep-burst` meet the 1,275-cycle target with the hold limit and
  copies, but the worst seed (burst-08, 1,231 cycles) leaves only 44, and
  the stage printout of the
  harness (`dv/sim/FAILURES.md`) shows a held packet waiting 400 to 800
  cycles for its release while the egress stream carries a beat every
  cycle, a wait that the budget does not bound.
- **Targets over seeds.** On the RTL before the hold limit, the weighted
  share missed on 4 of 8 seeds (worst 4.53%, one 2,048-byte grant of a
  weight-1 source, `make sim-sweep-share`) and the kill target on one of 8
  (1,388 cycles, seed 9407, `make sim-sweep-target-kill`). At dbaf1b9 seed
  9407 alone gives 853 cycles and passes. Neither sweep was run whole on
  this commit.
