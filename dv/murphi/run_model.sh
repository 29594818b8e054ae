#!/usr/bin/env bash
# run_model.sh MODEL OUTDIR [CONST [NAME=VALUE ...]]: check one model; with CONST, that
# decision is turned off and the check must find a counterexample; NAME=VALUE resizes a constant
set -eo pipefail
model=$1
out=$2
knob=${3:-}
shift $(( $# < 3 ? $# : 3 ))
name=$(basename "$model" .m)${knob:+_no_$knob}
mkdir -p "$out"
if [ -n "$knob" ]; then
  sed "s/^  $knob: 1;/  $knob: 0;/" "$model" > "$out/$name.m"
else
  cp "$model" "$out/$name.m"
fi
for size in "$@"; do
  sed -i "s/^  ${size%%=*}: [0-9]*;/  ${size%%=*}: ${size#*=};/" "$out/$name.m"
done
rumur --threads 2 --output "$out/$name.c" "$out/$name.m"
gcc -O2 -mcx16 -o "$out/$name" "$out/$name.c" -lpthread
start=$SECONDS
timeout 300 "$out/$name" > "$out/$name.log" 2>&1 || true
took="$(( SECONDS - start )) s"
if [ -z "$knob" ]; then
  if grep -q "No error found" "$out/$name.log"; then
    echo "PASS $name ($took): $(grep 'states,' "$out/$name.log" | sed 's/^[[:space:]]*//')"
  else
    echo "FAIL $name ($took): $(grep -A2 'error trace for' "$out/$name.log" | tail -1 | sed 's/^[[:space:]]*//')$(grep 'not hit' "$out/$name.log" | sed 's/^[[:space:]]*/ /')"
    exit 1
  fi
else
  if grep -q "error trace for" "$out/$name.log"; then
    echo "PASS $name ($took) finds: $(grep -A2 'error trace for' "$out/$name.log" | tail -1 | sed 's/^[[:space:]]*//')"
  else
    echo "FAIL $name ($took): no counterexample without $knob"
    exit 1
  fi
fi
