#!/usr/bin/env bash
# Synthesis and pre-placement timing of every unit from a snapshot of HEAD
set -euo pipefail

# The whole script is read before it runs, because bash reads a script as it
# goes and an edit of this file during a run of an hour would be picked up
# half way. The exit sits on the line of the call for the same reason.
main() {
  root=$1
  work=$2
  jobs=$3
  shift 3
  units=$*
  [ -n "$units" ] || { echo "synth: no unit given" >&2; exit 1; }
  : "${FLOW_HOME:?FLOW_HOME must point at the OpenROAD flow}"
  for tool in yosys openroad python3 git; do
    command -v "$tool" > /dev/null || { echo "synth: $tool not found" >&2; exit 1; }
  done

  # Snapshot of the committed tree
  # Synthesis reads the last commit so that edits in progress do not leak in.
  # Each commit gets its own snapshot folder, because runs of different units
  # may overlap. With ALN_SYN_TIMING_ONLY=1 the netlists of the last run are
  # timed again with the committed scripts.
  timing_only=${ALN_SYN_TIMING_ONLY:-0}
  commit=$(git -C "$root" rev-parse HEAD)
  src=$work/src/$commit
  mkdir -p "$work/src" "$work/out" "$work/lib"
  if [ ! -d "$src" ]; then
    staging=$(mktemp -d "$work/src/staging.XXXXXX")
    git -C "$root" archive HEAD rtl syn | tar -x -C "$staging"
    mv "$staging" "$src" 2> /dev/null || rm -rf "$staging"
  fi

  # Slow-corner RVT libraries
  nldm=$FLOW_HOME/platforms/asap7/lib/NLDM
  for name in AO INVBUF OA SIMPLE; do
    zcat "$nldm"/asap7sc7p5t_${name}_RVT_SS_nldm_2*.lib.gz > "$work/lib/$name.lib.tmp.$$"
    mv "$work/lib/$name.lib.tmp.$$" "$work/lib/$name.lib"
  done
  cp "$nldm/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib" "$work/lib/SEQ.lib.tmp.$$"
  mv "$work/lib/SEQ.lib.tmp.$$" "$work/lib/SEQ.lib"

  # One unit
  run_unit() {
    local unit=$1 top=$1 filelist=rtl/aln_full.f hierarchical=0 split=0
    if [ "$unit" = aln_top_reduced ]; then
      top=aln_top
      filelist=rtl/aln_reduced.f
    fi
    case " $hierarchical_units " in
      *" $unit "*) hierarchical=1 ;;
    esac
    case " $split_units " in
      *" $unit "*) hierarchical=1 split=1 ;;
    esac
    cd "$src"
    local out=$work/out/$unit
    local start=$(date +%s)
    if [ "$timing_only" = 1 ] && [ -f "$out/$top.v" ]; then
      time_unit "$unit" "$top" "$out" "$start"
      return 0
    fi
    rm -rf "$out"
    mkdir -p "$out"
    echo "$commit" > "$out/commit.txt"
    if [ "$split" = 1 ]; then
      echo split > "$out/mode.txt"
    elif [ "$hierarchical" = 1 ]; then
      echo hierarchical > "$out/mode.txt"
    else
      echo flat > "$out/mode.txt"
    fi

    if [ "$split" = 0 ]; then
      map_part "$out" "$top" "$filelist" "$hierarchical" "" yosys ||
        { echo "$unit: yosys failed" > "$out/failed"; return 0; }
    else
      map_split "$out" "$top" "$filelist" ||
        { echo "$unit: yosys failed" > "$out/failed"; return 0; }
    fi
    echo $(( $(date +%s) - start )) > "$out/yosys_seconds"
    time_unit "$unit" "$top" "$out" "$start"
  }

  # One Yosys run
  # The machine is shared, so a unit that outgrows its memory share fails on
  # its own instead of waking the kernel's out-of-memory killer.
  map_part() {
    local out=$1 top=$2 filelist=$3 hierarchical=$4 part=$5 log=$6 name=${7:-}
    (
      ulimit -v $((memory_gb * 1024 * 1024))
      ALN_TOP=$top ALN_FILELIST=$filelist ALN_LIBDIR=$work/lib ALN_OUT=$out ALN_SYN_DIR=$src/syn \
        ALN_HIERARCHICAL=$hierarchical ALN_PART=$part ALN_PART_NAME=$name \
        exec timeout 7200 yosys -q -l "$out/$log.log" -c "$src/syn/synth_unit.tcl"
    ) > "$out/$log.stdout" 2>&1
  }

  # Kept submodules, then the top, then one netlist
  map_split() {
    local out=$1 top=$2 filelist=$3 index=0 size module
    mkdir -p "$out/parts"
    map_part "$out" "$top" "$filelist" 1 list yosys || return 1
    [ -s "$out/parts/list.txt" ] || return 1

    # Largest parts first, so that the longest run starts at once when parts
    # are mapped side by side. A part is measured in wire bits of its module
    # and of every module below it, which read_slang names after the instance
    # path. Counting lines of RTLIL instead ranks a module of a few wide
    # bitmaps (the scheduler of aln_voq) far too low.
    awk 'NR == FNR {kept[$1] = 1; next}
      /^module / {name = substr($2, 2)}
      /^  wire width / {bits[name] += $3}
      END {
        for (module in kept) {
          path = module; sub(/^[^$]*\$/, "", path); total = 0
          for (name in bits) {
            below = name; sub(/^[^$]*\$/, "", below)
            if (below == path || index(below, path ".") == 1) total += bits[name]
          }
          print total, module
        }
      }' "$out/parts/list.txt" "$out/parts/elaborated.il" | sort -rn > "$out/parts/sizes.txt"
    while read -r size module; do
      echo "part$index $module" >> "$out/parts/names.txt"
      index=$((index + 1))
    done < "$out/parts/sizes.txt"
    [ "$index" = "$(grep -c . "$out/parts/list.txt")" ] || return 1
    export out top filelist
    xargs -P "$part_jobs" -L 1 bash -c 'map_part "$out" "$top" "$filelist" 1 "$2" "yosys.$1" "$1"' _ \
      < "$out/parts/names.txt" || return 1
    map_part "$out" "$top" "$filelist" 1 top yosys.top top || return 1
    local netlists=("$out/parts/top.v") macros=("$out/parts/top.macros.v") last
    for ((last = 0; last < index; last++)); do
      netlists+=("$out/parts/part$last.v")
      macros+=("$out/parts/part$last.macros.v")
    done
    cat "${netlists[@]}" > "$out/$top.v" || return 1
    cat "${macros[@]}" > "$out/$top.macros.v" || return 1
    rm -f "$out/parts/elaborated.il"
    python3 "$src/syn/split_stat.py" "$out" "$top" > "$out/split_stat.log" 2>&1
  }

  # Macro models and timing of one netlist
  time_unit() {
    local unit=$1 top=$2 out=$3 start=$4
    rm -f "$out/failed"
    python3 "$src/syn/macros.py" "$top" "$out/$top.v" "$out/$top.macros.v" \
      "$out/$top.mapped.v" "$out/$top.macros.lib" "$out/$top.macros.lef" > "$out/macros.log" 2>&1 ||
      { echo "$unit: macro models failed" > "$out/failed"; return 0; }
    local timing_gb=$memory_gb cap
    for cap in $timing_caps; do
      if [ "${cap%%=*}" = "$unit" ]; then
        timing_gb=${cap#*=}
      fi
    done
    (
      ulimit -v $((timing_gb * 1024 * 1024))
      ALN_TOP=$top ALN_LIBDIR=$work/lib ALN_OUT=$out ALN_SDC=$src/syn/constraint.sdc \
        exec timeout 7200 openroad -no_init -exit "$src/syn/timing.tcl"
    ) > "$out/openroad.log" 2>&1 || { echo "$unit: openroad failed" > "$out/failed"; return 0; }
    # A netlist timed again keeps the Yosys time of its own run
    local yosys_seconds=0
    if [ "$timing_only" = 1 ] && [ -f "$out/yosys_seconds" ]; then
      yosys_seconds=$(cat "$out/yosys_seconds")
    fi
    echo $(( $(date +%s) - start + yosys_seconds )) > "$out/seconds"
    echo "$unit done in $(cat "$out/seconds") s"
  }
  export -f run_unit map_part map_split time_unit
  export work src commit timing_only
  export hierarchical_units=${ALN_SYN_HIERARCHICAL:-}
  export split_units=${ALN_SYN_SPLIT:-}
  export memory_gb=${ALN_SYN_MEMORY_GB:-8}
  export timing_caps=${ALN_SYN_TIMING_GB:-}
  export part_jobs=${ALN_SYN_PART_JOBS:-1}

  printf '%s\n' $units | xargs -P "$jobs" -I{} bash -c 'run_unit {}'

  python3 "$src/syn/summary.py" "$work/out" $units | tee "$work/summary.txt"
}

main "$@"; exit
