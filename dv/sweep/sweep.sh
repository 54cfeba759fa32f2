#!/usr/bin/env bash
# One aln_sim run per named seed of a group, one figure per seed
#
# sweep.sh BIN SEEDS GROUP FIGURE JOBS LOGDIR [ARGS...]
#   FIGURE is recovery (largest charge, at most 1,275 cycles), goodput or
#   throughput (lower of the two directions) or share (largest share error).
set -u

bin=$1 seeds=$2 group=$3 figure=$4 jobs=$5 logdir=$6
shift 6

[[ -x $bin ]] || { echo "sweep $group: no harness at $bin"; exit 1; }
[[ -r $seeds ]] || { echo "sweep $group: no seed list $seeds"; exit 1; }
names=$(awk -v g="$group" '$1 !~ /^#/ && NF == 3 && $1 == g { print $2 ":" $3 }' "$seeds")
[[ -n $names ]] || { echo "sweep $group: no seeds of this group in $seeds"; exit 1; }
mkdir -p "$logdir"

# Runs in parallel, each into its own log
export bin logdir
printf '%s\n' $names | xargs -P "$jobs" -I{} bash -c '
  name=${1%%:*} seed=${1##*:}; shift
  "$bin" --name "$name" --seed "$seed" "$@" > "$logdir/$name.log" 2>&1
  echo $? > "$logdir/$name.rc"' _ {} "$@"

# Table in the order of the list
failed=0 worst="" worst_name=""
printf '%-16s %6s  %-12s %s\n' name seed "$figure" result
for entry in $names; do
  name=${entry%%:*} seed=${entry##*:}
  log=$logdir/$name.log
  result=$(grep -E '^(PASS|FAIL) ' "$log" | tail -n 1)
  case $figure in
    recovery) value=$(sed -n 's/^target kill-link recovery: \([0-9]*\) cycles.*/\1/p' "$log") ;;
    goodput) value=$(sed -n 's/^target \(ingress\|egress\) goodput: .*, \([0-9.]*\)%$/\2/p' "$log" | sort -g | head -n 1) ;;
    throughput) value=$(sed -n 's/^\(ingress\|egress\) throughput: .*, \(-\{0,1\}[0-9.]*\)% (.*/\2/p' "$log" | sort -g | head -n 1) ;;
    share) value=$(sed -n 's/^target source shares: worst error \([0-9.]*\)%.*/\1/p' "$log") ;;
    *) echo "sweep $group: unknown figure $figure"; exit 1 ;;
  esac
  note=""
  if [[ -z $result || $(cat "$logdir/$name.rc" 2>/dev/null) != 0 ]]; then
    note="failed, see $log"
  fi
  if [[ -z $value ]]; then
    note="no $figure figure in $log"
    value="-"
  elif [[ $figure == recovery && $value -gt 1275 ]]; then
    note="above 1275 cycles"
  fi
  [[ -n $note ]] && failed=$((failed + 1))
  printf '%-16s %6s  %-12s %s%s\n' "$name" "$seed" "$value" "${result:-no result line}" "${note:+ ($note)}"
  if [[ $value != - ]]; then
    lowest_worst=0
    [[ $figure == goodput || $figure == throughput ]] && lowest_worst=1
    if [[ -z $worst ]] || { [[ $lowest_worst == 1 ]] && awk -v a="$value" -v b="$worst" 'BEGIN { exit !(a < b) }'; } ||
       { [[ $lowest_worst == 0 ]] && awk -v a="$value" -v b="$worst" 'BEGIN { exit !(a > b) }'; }; then
      worst=$value worst_name=$name
    fi
  fi
done
if [[ $figure == recovery && -n $worst_name ]]; then
  grep -E '^recovery-(stages|stage) ' "$logdir/$worst_name.log"
fi
echo "sweep $group: worst $figure ${worst:--} (${worst_name:-none}), $failed of $(wc -w <<< "$names") seeds failing"
[[ $failed -eq 0 ]]
