#!/usr/bin/env bash
# usage: equiv.sh CONFIG GOLD_ROOT GATE_ROOT WORK
# Writes the unit of CONFIG from both trees as an AIG and proves the two
# sequentially equivalent with ABC's dsec. Exits 0 only on a proof.
set -euo pipefail
config=$1
gold=$2
gate=$3
work=$4

top=$(awk '$1 == "top" { print $2 }' "$config")
params=$(awk '$1 == "params" { $1 = ""; print }' "$config")
files=$(awk '$1 == "files" { $1 = ""; print }' "$config")
[ -n "$top" ] && [ -n "$files" ] || { echo "$config: no top or no files" >&2; exit 1; }
mkdir -p "$work"

# Asynchronous resets become synchronous and every flip-flop a plain one with
# a zero start, the same way in both trees.
write_aig() {
  local root=$1 out=$2 sources=() file
  for file in $files; do
    sources+=("$root/$file")
  done
  yosys -q -l "$out.log" -p "read_slang --unroll-limit 1000000 $params ${sources[*]} --top $top; \
    prep -top $top; flatten; memory_map; opt -fast; async2sync; techmap; opt -fast; \
    dfflegalize -cell \$_DFF_P_ 01; techmap; setundef -zero; aigmap; write_aiger -zinit $out"
  [ -s "$out" ] || { echo "$out: not written" >&2; exit 1; }
}

write_aig "$gold" "$work/gold.aig" &
gold_job=$!
write_aig "$gate" "$work/gate.aig"
wait "$gold_job"
yosys-abc -c "dsec $work/gold.aig $work/gate.aig" > "$work/dsec.log" 2>&1
grep -q "Networks are equivalent" "$work/dsec.log" || { tail -n 3 "$work/dsec.log" >&2; exit 1; }
