#!/usr/bin/env bash
# Synthesis, size check and layout of one block, with its outcome in a status file
#
# usage: pnr_block.sh BLOCK MAX_CELLS
# The flow's settings of the block come from the environment (syn/targets.mk).
set -u -o pipefail

block=$1
max_cells=$2
status=$PNR_WORK/status/$block
mkdir -p "$PNR_WORK/status"
rm -f "$status"

record() {
  echo "$*" > "$status"
  echo "pnr: $block: $*"
}

# Memory and time limits
# A block that outgrows its share fails on its own, instead of calling up the
# kernel's out-of-memory killer on the blocks beside it.
ulimit -v $((PNR_MEMORY_GB * 1024 * 1024))

# The flow's make runs one step at a time, whatever -j and -k make pnr has.
flow() {
  timeout --kill-after=60 $((PNR_HOURS * 3600)) \
    make -j1 --no-keep-going --no-print-directory -C "$(dirname "$ORFS_FLOW")" \
    DESIGN_CONFIG="$ALN_ROOT/syn/config.mk" WORK_HOME="$PNR_WORK" ${ALN_PNR_FLOW:-} "$@"
  local result=$? target=${*: -1}
  if [ $result -eq 124 ] || [ $result -eq 137 ]; then
    record "stopped after $PNR_HOURS hours in the flow's $target"
    exit 1
  elif [ $result -ne 0 ]; then
    record "failed in the flow's $target"
    exit 1
  fi
}

flow synth

if ! python3 "$ALN_ROOT/syn/layout/pnr_report.py" --max-cells "$max_cells" "$PNR_WORK" "$block"; then
  record "above the limit of $max_cells cells after synthesis"
  exit 1
fi

utilization=$(python3 "$ALN_ROOT/syn/layout/pnr_report.py" --utilization "$PNR_WORK" "$block") || {
  record "no utilization from the synthesis report"
  exit 1
}

flow CORE_UTILIZATION="$utilization" finish
record "finished"
