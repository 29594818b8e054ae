#!/usr/bin/env bash
# run_model.sh MODEL OUTDIR [CONST [NAME=VALUE ...]]: check one model; with CONST, that
# decision is turned off (or, for a constant that is 0, that alternative is turned on) and
# the check must find a counterexample; NAME=VALUE resizes a constant
set -eo pipefail
model=$1
out=$2
knob=${3:-}
shift $(( $# < 3 ? $# : 3 ))
name=$(basename "$model" .m)
mkdir -p "$out"
if [ -z "$knob" ]; then
  cp "$model" "$out/$name.m"
elif grep -q "^  $knob: 1;" "$model"; then
  name=${name}_no_$knob
  change="without $knob"
  sed "s/^  $knob: 1;/  $knob: 0;/" "$model" > "$out/$name.m"
elif grep -q "^  $knob: 0;" "$model"; then
  name=${name}_with_$knob
  change="with $knob"
  sed "s/^  $knob: 0;/  $knob: 1;/" "$model" > "$out/$name.m"
else
  echo "FAIL $name: no constant $knob"
  exit 1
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
    echo "FAIL $name ($took): no counterexample $change"
    exit 1
  fi
fi
