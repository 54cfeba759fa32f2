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

## Features that work today

Every unit is in RTL and wired at the top (`rtl/top/aln_top.sv`), and each has
its own test in `make test`:

- Segmentation of the 2048-bit ingress stream into cells with unaligned
  packing, two cells a cycle, a 14-bit sequence per destination and class.
- The VOQ unit: 8,192 VOQs from TM depth reports, credit balances with need up
  to a cap and return of unusable leftovers, dequeue commands by a pipelined
  round-robin, per-context send windows that hold until the segmenter has
  reported every packet, VOQ-state cells with change stamps and a refresh
  sweep, and sessions at the source.
- Spraying over 24 links by queued bytes through a pipelined shortlist, with a
  third lane for rescued and control cells and fencing of links that leave UP.
- The link layer on every link: 64-cell replay ring with SECDED, CRC-32 and
  CRC-16, Ack/Nak with coalesced Acks, NAK_SCHEDULED, replay timer and
  REPLAY_NUM, flow control, framing and relock, bring-up with training ids,
  retrain, failure and rescue of a failed link's cells. Flap damping and the
  error-rate retrain are not built.
- Reachability per link with aging and an atomically swapped link table.
- The reorder unit: merge of 24 receivers, reorder in 512 contexts with
  duplicate, window and session drops, a 4,096-cell SECDED buffer in 16 banks,
  whole-packet release at two cells a cycle and reorder timeouts.
- Reassembly into 2048-bit beats with whole-packet drop and the tuser error
  flag.
- The credit scheduler's table and pipeline: need-sized grants, the
  reservation pool, port and root shapers, credit packing with window updates,
  sessions at the destination and the source-lost timeout. Strict priority,
  WFQ and the audit are not built.
- APB4 configuration registers with a generated C header (`sw/aln_regs.h`, from
  `sw/registers.tsv` by `sw/gen_regs.py`). Counters, error capture and
  interrupts are not built; their address space answers with `pslverr`.

End to end, `aln_sim` passes these runs, each with every packet predicted by
the reference model and delivered exactly once or declared lost:

- `sim_loopback`: our own TM's packets through segmentation, spraying, 24
  links, the fabric model, reorder and reassembly, with credit from our own
  scheduler.
- `sim_ingress_95`: 95% of 800 Gb/s toward the 63 other cards with 1e-4 cell
  errors and link 7 killed at cycle 20,000.
- `sim_both_50_4src`, `sim_backpressure_4src`, `sim_reset_4src`: both
  directions at 50% (30% for the reset run) with four peers sending to us,
  egress backpressure, and a block reset in mid-traffic.

Runs in which all 63 peers send to us do not pass yet (see the known issues).

## Build and test

The test command, run by CI, is

    make lint elab test

| Target | What it runs |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the full and the reduced build |
| `make elab` | Yosys reads both builds and fails on a latch, loop, undriven or multiply driven net |
| `make test` | every unit and top-level test in `dv/*/tests.mk`, closing with `N passed, N failed` |
| `make sim` | builds the top-level harness `obj_dir/aln_sim` |
| `make model` | the Murphi models of the link protocol (rumur, outside CI) |

Tools: Verilator 5, slang, Yosys with `read_slang`, a C++17 compiler and zlib
(Debian package zlib1g-dev); `make model` also needs rumur. `.ci/run` installs
the Debian packages it needs.

A typical top-level run:

    make sim
    ./obj_dir/aln_sim --seed 3 --load 0.95 --cell-err 1e-4 --kill-link 7@20000 --cycles 200000

It prints delivered, lost and duplicated counts per context and each target's
measured value, and exits non-zero on any mismatch, assertion or watchdog.
`dv/sim/README.rst` lists its options.

## Measured results

Measured by `make test` unless another target is named. Unit figures come from
the unit testbenches, which drive the unit alone.

| Quantity | Target | Measured | Test |
| --- | --- | --- | --- |
| Link throughput, full cells, no errors | 99% of strobe rate less alignment | 99.16% | `link_tb_throughput` |
| Segmenter, 241-byte packets back to back | two cells a cycle | two cells every cycle, no input stall | `seg_basic` |
| Spray, data and control cells | two data and one control cell a cycle | 4,000 data and 2,000 control writes in 2,000 cycles | `spray_basic` |
| Reorder unit accept and release, full cells | two in, 1.9 out a cycle | 2.000 in, 1.998 out | `rob_reorder` |
| Reassembly output | one beat a cycle | 1.000 beats a cycle | `reasm_stream` |
| Port shaper grant rate | `PORT_RATE` | within 3% | `csched_shaping` |
| Loopback, 50% of 800 Gb/s, 30,000 cycles | no loss, no duplicate | 545 of 545 packets, none lost or duplicated | `sim_loopback` |
| Ingress only, 95% load, 1e-4 cell errors, link 7 killed, 40,000 cycles | 99.5% goodput, no loss or duplicate | 100.4% of offered (delivery includes the warm-up backlog), 1,497 of 1,497 packets | `sim_ingress_95` |
| Same run, longest stall of a busy context after the kill | 1,275 cycles | 375 cycles | `sim_ingress_95` |
| Both directions, 50% load, four peers sending | no loss, no duplicate | 1,121 of 1,121 packets | `sim_both_50_4src` |
| Goodput at 95% load both ways, 1e-4 cell errors, 200,000 cycles, all peers | 99.5% of offered load | ingress 102%, egress 84%; the run fails because traffic does not drain (known issue) | `make sim-target` |
| Recovery after a link kill, both directions, all peers | 1,275 cycles | longest context stall 13,944 cycles, egress goodput 84%; the run fails (known issue) | `make sim-target-kill` |
| Murphi message model (three parts) | finish within 5 minutes, no error | 3,249,125 states, 150 s, no error | `make model` |
| Murphi pipeline model | finish within 5 minutes, no error | 141,610 states, 51 s, no error | `make model` |
| Weighted shares of 16 sources into one port | within 3% | not measured, WFQ is not built | none |

No synthesis or timing run has been done, so no timing figure is claimed.

## Reduced configuration for `make pnr`

The build has one set of sizes, held in the configuration struct `AlnCfgFull`
of `rtl/pkg/aln_pkg.sv`. Place and route uses `AlnCfgReduced`, selected by the
file list `rtl/aln_reduced.f` (define `ALN_REDUCED`): 4 cards, 2 ports, 8
classes, 4 links, 64-slot rings, a 512-cell reorder buffer in 4 banks and a
256-cell window. Only table sizes change, the wire format is the same.
`syn/config.mk` and `syn/constraint.sdc` hold the flow configuration. The
`synth` and `pnr` targets are not written yet and no synthesis or layout has
been run.

## Known issues

The list of failing tests, with the reason for each, is
`dv/tests/known_issues.txt`; `make test` runs them and reports them without
failing. In short:

- **Peer traffic toward us stalls.** With all 63 other adapters sending, the
  receive buffers toward the egress merge stay full for long stretches, the
  fabric's replays hit overruns, every link retrains repeatedly, and the
  peers' packets arrive far too slowly. Every top-level run with all peers
  sending fails, so the full goodput and link-kill targets are measured only
  in the ingress direction. `dv/sim/FAILURES.md` holds the cases.
- **Shapers charged with granted bytes.** A backlogged source of 9,216-byte
  packets is granted `NEED_CAP` (16,384 bytes), sends one packet and returns
  the rest, but the port shaper was charged for the whole grant, so a
  100 Gb/s port delivered about 61 Gb/s with four peers into one port.
- **Pool register change.** Writing `POOL_BYTES` below its reset value trips an
  assertion in `aln_csched` (`sim_pool_9216`).
- **Not built:** strict priority and WFQ in `aln_csched` (so the weighted-share
  target cannot be measured), the credit audit, flap damping, retrain on an
  error-rate threshold, counters, error capture and interrupts, and the
  `synth`, `pnr`, `coverage`, `formal` and `mutants` targets.
- **VOQ table throughput.** The read-modify-write pipeline of `aln_voq` takes
  one operation a cycle in total (depth report, credit entry, retirement or
  sweep), not one of each, and one VOQ takes an operation every four cycles.
  With 241-byte packets the block then takes well under one depth report a
  cycle and delivers about half of the offered load (`sim_241_95`, and the
  case in `dv/sim/FAILURES.md`).
- **Open review findings.** `doc/design_review.rst` lists the faults found by
  the review of the changed plan that are still open (R3-2 to R3-8).
- **Link layer limits** seen in its tests: a very long XOFF leads to repeated
  retrains, because replays still go under XOFF, and the ring uses 61 of its
  64 slots because of the spray's margin.
- **Reduced build.** It is linted and elaborated, and `rob_reorder` also runs
  on it (`make test-rob_reorder_reduced`), but the other tests run only on the
  full build.
