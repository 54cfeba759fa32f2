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
  commands, with the refresh sweep ahead of it. Per-context send windows,
  VOQ-state cells with change stamps paced per destination, resend on
  request, and sessions at the source.
- Spraying over 24 links by queued bytes through a pipelined shortlist, with
  a third lane for rescued and control cells and fencing of links that leave
  UP.
- The link layer on every link: 64-cell replay ring with SECDED, CRC-32 and
  CRC-16, Ack/Nak with coalesced Acks, NAK_SCHEDULED, replay timer and
  REPLAY_NUM, flow control with replays and the replay timer held under XOFF,
  Naks marked as overrun or error, a cell age limit after which a link fails
  and is rescued, framing and relock, bring-up with training ids, retrain on
  rollover or on an error-rate threshold (`ERR_WINDOW`, `ERR_THRESHOLD`),
  flap damping (`DAMP_*`), and rescue of a failed link's cells. Each receiver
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
- The credit scheduler: entries and grants in separate pipelines, one
  VOQ-state entry a cycle behind a 64-cell queue with resend requests on
  overflow, sessions changed in one cycle, need-sized grants from a
  reservation pool whose size can be written at any time, the credit audit,
  port and root shapers charged per grant and refunded with returned bytes,
  strict priority (`CLASS_STRICT_p`) and WFQ (`CLASS_WEIGHT_p_LO/HI`) over the
  classes of each port, and start-time fair queueing over the 64 source flows
  of each (port, class) with `SOURCE_WEIGHT_n`, from per-source tag RAMs and a
  pipelined 64-way minimum.
- APB4 registers with a generated C header (`sw/aln_regs.h`, from
  `sw/registers.tsv` and `sw/events.tsv` by `sw/gen_regs.py`): configuration,
  32 counters per link and 8 per reorder context (48 bits, read through a
  snapshot window), 35 block counters (64 bits, high half latched on the
  low-half read), first-error capture with overflow and re-arm for 17 error
  classes, and a level interrupt with raw status, enable and pending
  registers.

## Build and test

The test command, run by CI, is

    make lint elab mutants-ci test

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
| `make model` | the Murphi models of the link protocol (rumur, outside CI) |

Tools: Verilator 5, slang, Yosys with `read_slang`, a C++17 compiler and zlib
(Debian package zlib1g-dev); `make mutants-ci` uses ccache when it is
installed; `make synth` also needs OpenROAD and the ASAP7 platform of the
OpenROAD flow; `make model` needs rumur. `.ci/run` installs the Debian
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
real cause, with capture, status, write-one-to-clear, re-arm and `irq_o`).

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
| Longest wait of a link head at the egress merge | bound of 242 cycles | 64 cycles | `rob_link_hold` |
| Reassembly output | one beat a cycle | 1.000 beats a cycle | `reasm_stream` |
| Four peers, 9,216-byte packets, one 100 Gb/s port | at least 97% | 100.3% (unit), 100.2 Gb/s by hand at the top level | `csched_wfq_refund` |
| Weighted shares of 16 sources into one port | within 3% of the weighted share | worst 2.57%, port at 100.1 Gb/s | `sim_wfq_share` |
| Both directions, 95% load, all peers | no loss, no duplicate | 2,084 of 2,084 packets, 100.0% both ways, no Nak on a clean link | `sim_both_95` |
| Ingress only, 95%, 1e-4 cell errors, link 7 killed | 99.5% goodput, 1,275-cycle recovery | 100.0%, 454 cycles | `sim_ingress_95` |
| Goodput at 95% load both ways, 1e-4 cell errors, all peers, 200,000 cycles | 99.5% of the offer, no loss or duplicate | 100.000% ingress (760.0 Gb/s offered), 100.000% egress (770.3 Gb/s offered), 18,639 of 18,639 packets, none lost or duplicated | `make sim-target` |
| Same with link 7 killed at cycle 20,000 | 1,275-cycle recovery, no loss or duplicate | 100.000% both ways, none lost or duplicated, longest stall of a busy context 747 cycles | `make sim-target-kill` |
| 241-byte packets at 95%, all peers | 99.5% goodput | ingress 100.0%, egress 99.26%; the run fails (known issue) | `sim_241_95` |
| Murphi message model (three parts) | finish within 5 minutes, no error | 3,249,125 states, 150 s, no error (earlier run, not repeated) | `make model` |
| Murphi pipeline model | finish within 5 minutes, no error | 141,610 states, 51 s, no error (earlier run, not repeated) | `make model` |

Synthesis and pre-placement timing at 425 MHz, ASAP7 RVT cells at the slow
corner, measured by `make synth` (RAMs as black-box macros, nets buffered
before timing, details in `syn/README.rst`). Only three units have finished so
far, from snapshots of earlier commits:

| Unit | Worst slack | Total negative slack | Cells | Area (um2, without RAMs) |
| --- | --- | --- | --- | --- |
| `aln_reach` | +970 ps | 0 | 23,442 | 3,745 |
| `aln_reasm` | -63 ps | -93,319 ps | 105,490 | 13,060 |
| `aln_csched` | -155 ps | -26,241 ps | 501,582 | 68,200 |

The other units and the reduced top have not been synthesized yet, and the
timing step of `aln_lmgr` failed.

## Mutants

A mutant is a deliberate test bug: one line of a unit's RTL changed in a copy
of the tree, which that unit's own tests must catch. `dv/mutants/mutants.tsv`
is drawn by `dv/mutants/draw.py` with a fixed seed and committed before any
run, and `dv/mutants/survivors.txt` gives each survivor with its reason.
`make mutants-ci` runs the 30 rows of the units reach, reasm, seg, spray, lib
and csr: 24 are killed by their unit tests and 6 survive, each listed in
`survivors.txt` as equivalent by reading (none was proved with eqy). The 20
rows of aln_rob, aln_voq, aln_csched and the link units are drawn but have not
been run. `make mutants-ci` took about 4 minutes on 8 cores.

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

- **241-byte packets at 95% from every peer** (`sim_241_95`). The ingress
  reaches 100% of its offer, but the VOQ-state entries of 63 peers come faster
  than the credit scheduler's one entry a cycle. Dropped cells are repaired by
  resend requests, which go out one per `CREDIT_REFRESH` over all sources, so
  one peer waits for credit and the egress delivers 99.26% of its offer. The
  second entry path that the review proposed (finding R4-11) and a second
  decision lane in the VOQ unit (finding R4-16) are not built.
- **Recovery after an error burst and after a series of kills**
  (`sim_link_err_burst`, `sim_link_kill_series`). Nothing is lost or
  duplicated, but a busy context stalls 2,024 and 1,416 cycles against the
  1,275-cycle target.
- **Control-cell drops** (`sim_drop_voq_state`, `sim_drop_credit`). After
  dropped VOQ-state cells some of our VOQs keep a stale level at their
  destination and the credit invariant fails at the end, and lost credit cells
  toward us are not repaired in time. The audit also does not release pool
  bytes of cells that were dequeued but never arrived; they stay held until
  the source's next session.
- **Weighted shares.** `sim_wfq_share` meets 3% with `NEED_CAP` = 2,048 and
  256-byte packets and stops at the end of its window, so it skips the drain
  checks. Grants are whole needs charged at retirement (finding R4-7), which
  leaves little margin at weight 1.
- **Egress merge rate.** The merge takes at most two data cells a cycle, so
  64-byte packets at the links' full rate (about 4.4 cells a cycle) would
  overrun the receivers whatever their depth. Overrun-free operation has been
  shown only on the fixed seeds of the tests.
- **Timing.** `make synth` finished for three units only: aln_reach meets
  425 MHz, aln_reasm misses by 63 ps and aln_csched by 155 ps before
  placement. The other units, the reduced top and the pipelining of the
  missing paths are not done. `make pnr`, `coverage` and `formal` are not
  written.
- **Registers and interrupts.** The capture detail words read 0, because no
  unit provides header fields or syndromes yet. When a failure suppresses a
  damped link, the capture shows only the failure kind and sets the overflow
  flag (`sim_irq_damping`). The reorder-timeout and uncorrectable-buffer
  interrupts have no top-level test: the fabric model cannot yet lose a data
  cell for good, and nothing at the ports can corrupt the reorder buffer.
- **Mutants.** The mutants of aln_rob, aln_voq, aln_csched and the link units
  are drawn but have not been run. Survivors listed as equivalent were judged
  by reading, not proved with eqy.
- **Link layer.** An XOFF longer than 8 replay timeouts now fails and rescues
  the link (the cell age limit). A link that keeps retraining on errors while
  making progress is removed only by that limit.
- **Models.** `make model` needs rumur, which is not installed by `.ci/run`;
  the model figures above are from an earlier run and were not repeated.
