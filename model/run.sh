#!/usr/bin/env bash
# run.sh MODEL RUN [CONST=VALUE...]: check one configuration of a Murphi model
set -euo pipefail

model=$1
run=$2
shift 2
dir=build/model
mkdir -p "$dir"
src=$dir/$run.m
cp "model/$model.m" "$src"
for setting in "$@"; do
  name=${setting%%=*}
  grep -q "^  $name:" "$src" || { echo "$model has no constant $name"; exit 1; }
  sed -i "s/^\(  $name:\) [^;]*;/\1 ${setting#*=};/" "$src"
done

rumur --quiet --threads "${MODEL_THREADS:-2}" --deadlock-detection off --output "$dir/$run.c" "$src"
cc -O2 -mcx16 -o "$dir/$run" "$dir/$run.c" -lpthread
start=$SECONDS
"$dir/$run" > "$dir/$run.log" 2>&1 || true
states=$(grep -o '[0-9]* states, [0-9]* rules fired' "$dir/$run.log" | tail -1)
if grep -q 'No error found' "$dir/$run.log"; then
  echo "$run: pass, $states, $((SECONDS - start)) s"
else
  echo "$run: FAIL, see $dir/$run.log"
  exit 1
fi
