#!/usr/bin/env bash
# usage: alp_sweep.sh OUT_DIR JOBS "SEEDS" "TARGETS" [MAKE_ARGS...]
# Runs every target on every seed, each run in a build folder of its own, and writes one
# line per run to OUT_DIR/results.txt and one line per target to OUT_DIR/summary.txt.
# @SEED@ in a target name stands for the seed of the run. SWEEP_ORDER=target runs every seed
# of a target before the next target, instead of every target of a seed before the next seed.
# A run that has not started by SWEEP_UNTIL (any date that date -d reads) is not started and
# is written down as not run. SWEEP_RESUME=1 keeps the finished runs of an earlier sweep into
# the same folder and starts only the others.
set -uo pipefail
out=$1
jobs=$2
seeds=$3
targets=$4
shift 4
export SWEEP_OUT=$out
export SWEEP_MAKE="${MAKE:-make} --no-print-directory $*"
order=${SWEEP_ORDER:-seed}
until_epoch=0
if [ -n "${SWEEP_UNTIL:-}" ]; then
  until_epoch=$(date -d "$SWEEP_UNTIL" +%s) || { echo "sweep: cannot read SWEEP_UNTIL=$SWEEP_UNTIL" >&2; exit 2; }
fi
export SWEEP_UNTIL_EPOCH=$until_epoch
case $order in
  seed | target) ;;
  *) echo "sweep: SWEEP_ORDER=$order, expected seed or target" >&2; exit 2 ;;
esac

mkdir -p "$out"
if [ "${SWEEP_RESUME:-0}" = 1 ] && [ -f "$out/results.txt" ]; then
  grep -E ' (PASS|FAIL),' "$out/results.txt" >"$out/results.kept" || true
  mv "$out/results.kept" "$out/results.txt"
else
  : >"$out/results.txt"
fi

run_one() {
  local seed=$1 target=${2//@SEED@/$1}
  local dir="$SWEEP_OUT/s$seed/$target"
  if [ "$SWEEP_UNTIL_EPOCH" -gt 0 ] && [ "$(date +%s)" -ge "$SWEEP_UNTIL_EPOCH" ]; then
    echo "sweep: seed $seed $target NOTRUN, past the end of the sweep" >>"$SWEEP_OUT/results.txt"
    return
  fi
  mkdir -p "$dir"
  local start end rc cpu
  start=$(date +%s.%N)
  TIMEFORMAT="%U %S"
  # shellcheck disable=SC2086
  { time $SWEEP_MAKE BUILD="$dir" TOP_SEED="$seed" MESH_SEED="$seed" TOP_ISA_SEEDS="$seed" TOP_JOBS=1 \
      "$target" >"$dir/make.log" 2>&1; } 2>"$dir/time.txt"
  rc=$?
  end=$(date +%s.%N)
  cpu=$(awk 'NF == 2 { printf "%.1f", $1 + $2 }' "$dir/time.txt")
  [ -n "$cpu" ] || cpu=unknown
  local verdict=PASS
  [ "$rc" -eq 0 ] || verdict=FAIL
  awk -v s="$seed" -v t="$target" -v v="$verdict" -v c="$cpu" -v a="$start" -v b="$end" \
    'BEGIN { printf "sweep: seed %s %s %s, %s s processor, %.1f s wall\n", s, t, v, c, b - a }' \
    >>"$SWEEP_OUT/results.txt"
}
export -f run_one

if [ "$order" = seed ]; then
  for seed in $seeds; do
    for target in $targets; do
      echo "$seed $target"
    done
  done
else
  for target in $targets; do
    for seed in $seeds; do
      echo "$seed $target"
    done
  done
fi | while read -r seed target; do
  grep -qF "sweep: seed $seed ${target//@SEED@/$seed} " "$out/results.txt" || echo "$seed $target"
done | xargs -P "$jobs" -L 1 bash -c 'run_one "$0" "$1"'

sort -k3,3n -k4,4 -o "$out/results.txt" "$out/results.txt"
nseeds=$(wc -w <<<"$seeds")
runs=$(grep -c '^sweep:' "$out/results.txt" || true)
failed=$(grep -c ' FAIL,' "$out/results.txt" || true)
notrun=$(grep -c ' NOTRUN,' "$out/results.txt" || true)
runs=$((runs - notrun))
expected=$((nseeds * $(wc -w <<<"$targets")))
{
  for target in $targets; do
    pick='{ name = t; gsub("@SEED@", $3, name) } $4 == name'
    pass=$(awk -v t="$target" "$pick"' && $5 == "PASS," { n++ } END { print n + 0 }' "$out/results.txt")
    fails=$(awk -v t="$target" "$pick"' && $5 == "FAIL," { printf " %s", $3 }' "$out/results.txt")
    missing=$(awk -v t="$target" "$pick"' && $5 == "NOTRUN," { printf " %s", $3 }' "$out/results.txt")
    cpu=$(awk -v t="$target" "$pick"' && $5 != "NOTRUN," { s += $6 } END { printf "%.0f", s }' "$out/results.txt")
    echo "sweep: $target passed $pass of $nseeds seeds, $cpu s processor${fails:+, failed on seeds$fails}${missing:+, not run on seeds$missing}"
  done
  echo "sweep: $runs of $expected runs finished, $failed failed, $notrun not run"
} | tee "$out/summary.txt"
[ "$runs" -eq "$expected" ] && [ "$failed" -eq 0 ]
