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
  VOQ, with forwarding between operations on one VOQ. A dirty bitmap feeds a
  decision pipeline that works out balances, needs, levels, returns and
  commands, with the refresh sweep ahead of it (it takes at most every
  second decision while changed VOQs wait). Commands are charged packet by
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
  retrain, a quarter of the threshold for one window after a failure, flap
  damping (`DAMP_*`), and rescue of a failed link's cells. Each receiver
  holds four cells toward the egress merge.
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

    make lint elab model mutants-ci test

| Target | What it runs |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the full and the reduced build |
| `make elab` | Yosys reads both builds and fails on a latch, loop, undriven or multiply driven net |
| `make test` | every unit and top-level test in `dv/*/tests.mk`, in parallel, closing with `N passed, N failed` |
| `make mutants-ci` | the unit mutants of the CI set of units (see Mutants) |
| `make sim` | builds the top-level harness `obj_dir/aln_sim` |
| `make sim-target`, `make sim-target-kill` | the 200,000-cycle target runs, outside CI |
| `make synth` | synthesis and pre-placement timing of every unit on ASAP7, outside CI (`syn/README.rst`) |
| `make mutants` | every unit mutant of `dv/mutants/mutants.tsv`, outside CI |
| `make link-planted` | each link-protocol counterexample test against a copy of the RTL without its fix, outside CI |
| `make model` | the Murphi models of the link protocol with rumur |
| `make coverage` | line and branch coverage of the RTL over every top-level run, outside CI |
| `make formal` | SymbiYosys proofs of the FIFO, the round-robin arbiter and the SECDED code, outside CI |

Tools: Verilator 5, slang, Yosys with `read_slang`, a C++17 compiler and zlib
(Debian package zlib1g-dev); `make mutants-ci` uses ccache when it is
installed; `make synth` also needs OpenROAD and the ASAP7 platform of the
OpenROAD flow; `make model` needs rumur; `make formal` needs SymbiYosys with
the ABC engine. `.ci/run` installs the Debian
packages it needs.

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
the unit testbenches, which drive the unit alone.

| Quantity | Target | Measured | Test |
| --- | --- | --- | --- |
| Link throughput, full cells, no errors | 99% of strobe rate less alignment | 99.16% | `link_tb_throughput` |
| VOQ table, depth reports on one VOQ | one a cycle | 0.998 a cycle, 2.04 table operations a cycle in all | `voq_table_rate` |
| Reorder unit accept and release, full cells | two in, 1.9 out a cycle | 2.000 in, 1.998 out | `rob_reorder` |
| Every reorder-buffer cell usable with egress held | all 4,096 cells taken, no timeout | 4,096 taken, no timeout | `rob_full_buffer` |
| Longest wait of a link head at the egress merge | bound of 243 cycles | 64 cycles | `rob_link_hold` |
| Reassembly output | one beat a cycle | 1.000 beats a cycle | `reasm_stream` |
| Four peers, 9,216-byte packets, one 100 Gb/s port | at least 97% | 100.3% (unit), 100.2 Gb/s by hand at the top level | `csched_wfq_refund` |
| Weighted shares of 16 sources into one port | within 3% of the weighted share | worst 2.50% | `sim_wfq_share` |
| Four peers, 9,216-byte packets into one port, pool cut to 32 KB | port at 50 Gb/s or more | 99.1 Gb/s | `sim_pool_9216` |
| Both directions, 95% load, all peers | no loss, no duplicate | 2,084 of 2,084 packets, 100.0% both ways, no Nak on a clean link | `sim_both_95` |
| Ingress only, 95%, 1e-4 cell errors, link 7 killed | 99.5% goodput, 1,275-cycle recovery | 100.0%, 375 cycles | `sim_ingress_95` |
| Goodput at 95% load both ways, 1e-4 cell errors, all peers, 200,000 cycles | 99.5% of the offer, no loss or duplicate | 100.000% ingress (760.0 Gb/s offered), 100.000% egress (770.3 Gb/s offered), no packet lost or duplicated, no Nak on a clean link | `make sim-target` |
| Same with link 7 killed at cycle 20,000 | 1,275-cycle recovery, no loss or duplicate | 100.000% both ways, no packet lost or duplicated, longest stall of a busy context 863 cycles | `make sim-target-kill` |
| 241-byte packets at 95%, all peers | 99.5% goodput | 100.000% ingress (760.0 Gb/s offered), 100.000% egress (772.3 Gb/s offered), no VOQ-state cell dropped, drained | `sim_241_95` |
| Link killed in each direction, in a replay, returned, flapping, XOFF held, at 95% both ways | 1,275-cycle recovery, no loss or duplicate | longest wait 498 to 1,061 cycles | `sim_link_kill_*`, `sim_link_return`, `sim_link_flap`, `sim_link_xoff` |
| Interrupt after its cause, at the ports | within the testbench's bound after the cause (16 cycles, the timeout 771), since the specification gives no latency | link failure 325 cycles after the last alignment word (`ALIGN_LOSS` 320), suppression one cycle later, error-rate retrain 4 cycles after the fourth bad cell, reorder timeout 2,235 cycles after the last cell (`REORDER_TIMEOUT` 2,048) | `sim_irq_link_kill`, `sim_irq_damping`, `sim_irq_retrain`, `sim_irq_reorder_timeout` |
| Seven links killed 1,500 cycles apart | 1,275-cycle recovery, no loss or duplicate | 1,260 cycles | `sim_link_kill_series` |
| Error burst on one link, retrained by error rate | 1,275-cycle recovery, no loss or duplicate | not met: 1,900 cycles on seed 2108 (647 before the VOQ adoption fix), 1,949 and 1,541 on seeds 2203 and 2206, 885 on 2204; no loss or duplicate | `sim_link_err_burst`, `sim_link_err_burst_2203`, `_2204`, `_2206` (known issues) |
| Murphi message model (three parts) | finish within 5 minutes, no error | 3,249,125 states, 168 s, no error | `make model` |
| Murphi pipeline model | finish within 5 minutes, no error | 141,610 states, 50 s, no error | `make model` |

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
| `aln_lrx` | flat | 0041ac2 | +204 ps | 0 | 49,710 | 7,607 |
| `aln_ltx` | flat | 4e9c27a | +36 ps | 0 | 40,609 | 5,455 |
| `aln_lmgr` | flat | 3ce54b1 | +164 ps | 0 | 104,228 | 13,987 |
| `aln_spray` | flat | f366f10 | +297 ps | 0 | 244,130 | 33,566 |
| `aln_csched` | flat | f366f10 | +436 ps | 0 | 1,124,563 | 127,308 |
| `aln_voq` | split | 45230af | +139 ps | 0 | 908,369 | 112,536 |
| `aln_rob` | hierarchical | 0041ac2 | -1,032 ps | -64,367 ps | 976,456 | 111,544 |
| `aln_rob_buffer` (alone) | flat | 029262e | -72 ps | -626 ps | 369,607 | 37,939 |
| `aln_rob_merge` (alone) | flat | 029262e | +297 ps | 0 | 211,099 | 26,527 |
| `aln_top_reduced` | flat | f366f10 | +43 ps | 0 | 1,862,188 | 235,189 |

The link transmitter and manager meet since their events, detail words and
counter pulses leave through registers (one cycle later at the registers,
as the specification now states). The whole `aln_voq` meets with its worst
path on the segmenter's old-command query (`seg_old_voq_i` to `seg_old_o`).

The reorder unit does not meet. Its worst path runs from a timeout stamp RAM
through the dispatcher of `aln_rob_control` and both data-lane arbiters of
the merge to the second arbiter's pointer, 1,032 ps over. Registering the
bank blocks at the merge's input cut it (the merge alone then met by 297 ps,
row above), but it moved the error-burst recovery of `sim_link_err_burst`
from 647 to 1,846 cycles against the 1,275-cycle target, so it was taken back
out (two attempts). The merge row above is of that code, not of HEAD. The
buffer alone misses by 72 ps on its SECDED flags and the second lane's
allocation, after two attempts. `aln_csched` and `aln_spray` were not run
again after their detail-word registers. The reduced top (`aln_top_reduced`)
meets at f366f10, flat, with its worst path from a reorder-buffer bank to the
release unit's byte count. That netlist was mapped in 2,114 s of Yosys and
timed in about 30 minutes of OpenROAD with 16 GB allowed, so it predates the
timing changes of the link and reorder units. A hierarchical run at 4e9c27a
was stopped after 70 minutes of generic optimization to make room for the
whole units.

## Formal proofs

`make formal` runs SymbiYosys with ABC's PDR engine, so every proof is
unbounded. The wrappers in `dv/formal` drive the unit from free inputs.

| Proof | Unit and size | Property |
| --- | --- | --- |
| `fv_fifo` | `aln_fifo`, 4 entries of 8 bits | order, count, valid and ready against a reference queue, flush |
| `fv_rr_arb` | `aln_rr_arb`, 5 requesters | one-hot grant to a requester only, grant whenever a request is up, index matches, a waiting requester sees at most 4 grants to others |
| `fv_secded32`, `fv_secded64` | `aln_secded_enc` and `aln_secded_dec`, 32 and 64 data bits | no error, any single flipped code bit corrected and flagged, any two flagged as uncorrectable |

All four pass. At the 128 data bits the design uses, PDR found no answer
within 10 minutes, so that instance is checked only by simulation
(`lib_secded`). Each proof was also run once against a copy of its unit with a
planted bug (a count that also rises on a push with a pop, an arbiter pointer
that never moves, a double-error flag raised on single errors), and each gave
a counterexample.

## Coverage

`make coverage` builds `aln_sim` with Verilator line coverage and runs every
top-level test with it. At fd7ed96 the runs hit 5,035 of 5,218 lines (96.5%)
and 2,326 of 2,444 branches (95.2%) of the RTL. The summary per file and the
annotated sources are written to `build/coverage`. Toggle coverage is not
collected, and the RTL has no cover properties.

## Mutants

A mutant is a deliberate test bug: one line of a unit's RTL changed in a copy
of the tree, which that unit's own tests must catch. `dv/mutants/mutants.tsv`
is drawn by `dv/mutants/draw.py` with a fixed seed and committed before any
run, and `dv/mutants/survivors.txt` gives each survivor with its reason. Each
row names the commit its line refers to, and the runner follows the line
through later changes. A row whose text has left the RTL leaves the table with
a note (three rows so far). A stale row, a mutant that does not build, a
time-out or a unit whose unmutated tests fail makes the target fail.

The table holds 48 rows over 10 units. `make mutants-ci` runs those of reach,
reasm, seg, spray, lib, csr, voq, csched and link. `make mutants` adds the
reorder unit, left out of CI because its unmutated tests alone take about
15 minutes and one of its mutants is caught only by the cycle watchdog. Every
row run so far is killed except 10 listed in `survivors.txt` as equivalent by
reading (none was proved with eqy). Two test gaps found this way were closed
by new checks (`rob_drop_burst`, and the spacing of VOQ-state cells in every
VOQ test).

## Reduced configuration for `make pnr`

The build has one set of sizes, held in the configuration struct `AlnCfgFull`
of `rtl/pkg/aln_pkg.sv`. Place and route uses `AlnCfgReduced`, selected by the
file list `rtl/aln_reduced.f` (define `ALN_REDUCED`): 4 cards, 2 ports, 8
classes, 4 links, 64-slot rings, a 512-cell reorder buffer in 4 banks and a
256-cell window. Only table sizes change, the wire format is the same.
`syn/config.mk` and `syn/constraint.sdc` hold the flow configuration. The
`pnr` target is not written yet and no layout has been run.

## Known issues

The failing tests, with the reason for each, are listed in
`dv/tests/known_issues.txt`; `make test` runs them and reports them without
failing. `dv/sim/FAILURES.md` holds the top-level cases. In short:

- **Egress merge rate for small packets** (`rob_small_cells`). The merge takes
  at most two data cells a cycle. Single-cell 64-byte packets at the links'
  full rate bring 4.4 cells a cycle, and the receivers overrun within about
  30 cycles. With grants of 235 bytes a cycle a burst of such cells still
  arrives at 3.7 a cycle. Packets of 118 bytes and more stay under two cells
  a cycle at the credit rate.
- **Credit for small packets.** With 512-byte quanta, small packets spread
  over many VOQs each hold a 512-byte grant for about 400 cycles, so the
  262,144-byte pool allows about 1.3 grants a cycle (an estimate, not run).
  The VOQ-state lanes take four entries a cycle, while source pacing allows
  bursts of up to 13.8; the excess is dropped and asked for again by a resend
  request.
- **Audit of pool bytes.** Bytes of cells that were dequeued but never arrived
  (a data cell lost inside the fabric) stay in the pool until the source's
  next session. The audit that would release them is planned in the
  specification (review findings R5-7 to R5-9) but not built.
- **Review findings open.** R4-16 (a second decision lane in the VOQ unit) is
  not built; the wait of a changed VOQ is bounded in the specification
  instead. R5-22 and R5-23 (the merge's stated bounds under the bank
  override) are open in the specification.
- **Timing.** The reorder unit misses 425 MHz before placement by 1,032 ps
  and its buffer alone by 72 ps (see the synthesis table), the reduced top's
  figure is of an older commit, and `aln_csched` and `aln_spray` were not
  timed again after their detail-word registers. `aln_ltx` meets by 36 ps only. Each unit's
  ports are assumed to be registered at both ends, so a path from one unit's
  port to another's is timed only in the whole-unit runs. `make pnr` is not
  written and hold is not reported.
- **Coverage and proofs.** `make coverage` counts lines and branches of the
  top-level runs only (no toggle coverage and no cover properties), and lines
  inside functions that run only at elaboration count as missed. `make
  formal` proves library units only.
- **Detail words.** Every error class gives its detail word, but the
  credit-error, context-drop and dropped-control-cell details are checked only
  in the unit testbenches (the reorder unit's only for consistency with their
  events), no test reads the carried sequence of an Ack or Nak, and the
  spray's detail is that of the last drop of the cycle.
- **Test conditions.** The reorder-timeout and ring-injection interrupt runs
  use `REORDER_TIMEOUT` = 2,048, below the specification's minimum for safe
  timeouts, to keep them short (no link errs in them). The ECC runs check the
  syndrome only for being non-zero and find the damaged packet by counting.
- **Link layer.** For one `ERR_WINDOW` after a failure the error-rate check
  acts on a quarter of `ERR_THRESHOLD`. That fraction was chosen on the one
  error-burst run (half was tried first and gave 2,268 cycles), and only that
  run exercises it after a failure other than an error-rate one.
- **Error-burst recovery.** The 1,275-cycle recovery target is not met for
  an error burst. The recovery depends on when in the burst the link
  retrains or fails, so small changes elsewhere move it: the fix of the VOQ
  adoption race moved `sim_link_err_burst` (seed 2108) from 647 to 1,900
  cycles, and a timing change of the reorder unit had moved it to 1,846
  before that change was taken out. Seeds 2203 and 2206 wait 1,949 and 1,541
  cycles, and on 2204 and 2206 the fabric end fails instead of joining our
  retrain. All four runs are known issues; none loses or duplicates a
  packet. `sim_link_kill_series` passes with little margin (1,260 of 1,275
  cycles).
  The injection hook of the rings is exercised only at the top level.
