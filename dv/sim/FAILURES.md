# Top-level failures

Cases where the design disagrees with the interface specification or misses a
target, as found by aln_sim. Each case gives the stimulus, what is expected
and what the design does. The runs below were built on commit 1657bba. On
that tree the target runs, the error burst of `sim_link_err_burst` and every
link-kill run pass with the same figures as before the timing changes.

## A VOQ that never gets a VOQ-state entry

- Stimulus: the error-burst scenario on seed 2202 (`aln_sim --seed 2202
  --load 0.95 --cell-err 1e-4 --error-burst 15@20000:3000:0.2 --reg
  ERR_THRESHOLD=16 --cycles 34000`, test `sim_err_burst_2202`). Adding
  `--trace-voq 3,13,0 --watchdog 12000` shows the case in the first 12,000
  cycles.
- Expected: our TM's report of VOQ 3/13/0 (depth 3,176, accepted at cycle
  9,029) is followed by a VOQ-state entry toward card 3, a grant and a
  dequeue command (VOQ-state entries). Without the burst option the same
  seed applies the entry at card 3 about 200 cycles after the report.
- Seen: no VOQ-state cell that carries VOQ 3/13/0 reaches card 3, fresh or
  not, and no command comes. The packet stays at the TM and the run stops on
  a 20,000-cycle stall with 2,443 of 2,444 packets delivered. The burst only
  starts at cycle 20,000, so it is not the cause. The refresh sweep, every
  65,536 cycles at the defaults, comes after the stall limit.
