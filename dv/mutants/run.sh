#!/usr/bin/env bash
# usage: run.sh all | UNIT...
# MUTANT_IDS, when set, narrows the rows of these units to the ids it names.
# A unit is named by its test list in dv/tests. make mutants sets
# SIM_ERROR_LINES from the simulator's make include.
set -euo pipefail
cd "$(dirname "$0")/../.."

table=dv/mutants/mutants.tsv
waivers=dv/mutants/waivers.tsv
equivalent=dv/mutants/equivalent.tsv
work=${MUTANT_DIR:-build/mutants}
jobs=${MUTANT_JOBS:-1}
proof_timeout=${MUTANT_PROOF_TIMEOUT:-1800}
proof_memory=${MUTANT_PROOF_MEMORY:-6}
make_command=${MAKE:-make}
: "${SIM_ERROR_LINES:?SIM_ERROR_LINES is not set: run this through make mutants}"

fail() {
  echo "run.sh: $*" >&2
  exit 1
}

[ -f "$table" ] || fail "$table: not found"
[ -f "$waivers" ] || fail "$waivers: not found"
[ -f "$equivalent" ] || fail "$equivalent: not found"
[ $# -gt 0 ] || fail "no unit is enabled: name units of dv/tests or all"
units=("$@")
[ "$*" = all ] && units=()
for unit in "${units[@]}"; do
  [ -f "dv/tests/$unit.list" ] || fail "unit $unit has no test list dv/tests/$unit.list"
done

unit_of() {
  local list
  for list in dv/tests/*.list; do
    [ "$list" = dv/tests/known_issues.list ] && continue
    if awk -v name="$1" '{ sub(/#.*/, "") } $1 == name { found = 1 } END { exit !found }' "$list"; then
      basename "$list" .list
      return
    fi
  done
}

enabled() {
  local unit
  [ ${#units[@]} -eq 0 ] && return 0
  for unit in "${units[@]}"; do
    [ "$unit" = "$1" ] && return 0
  done
  return 1
}

# table rows
declare -A row_file row_line row_class row_old row_new row_test row_unit
ids=()
skipped=0
while IFS=$'\t' read -r id file line class old new test extra; do
  case "$id" in
    '#'* | '' | id) continue ;;
  esac
  [ -n "$test" ] && [ -z "${extra:-}" ] || fail "$table: row $id does not have exactly 7 fields"
  [ -z "${row_file[$id]:-}" ] || fail "$table: id $id appears twice"
  unit=$(unit_of "$test")
  if ! enabled "$unit" || { [ -n "${MUTANT_IDS:-}" ] && [[ " $MUTANT_IDS " != *" $id "* ]]; }; then
    skipped=$((skipped + 1))
    continue
  fi
  ids+=("$id")
  row_file[$id]=$file
  row_line[$id]=$line
  row_class[$id]=$class
  row_old[$id]=$old
  row_new[$id]=$new
  row_test[$id]=$test
  row_unit[$id]=${unit:-none}
done < "$table"

# waivers, at most two, each with its reason
declare -A waiver=()
waived=0
while IFS=$'\t' read -r id reason; do
  case "$id" in
    '#'* | '' | id) continue ;;
  esac
  [ -n "${reason// /}" ] || fail "$waivers: waiver of $id gives no reason"
  grep -q "^$id	" "$table" || fail "$waivers: $id is not in $table"
  waiver[$id]=$reason
  waived=$((waived + 1))
done < "$waivers"
[ "$waived" -le 2 ] || fail "$waivers: $waived waivers, at most 2 are allowed"

# equivalence proofs, one line for each proof of a row
declare -A proofs=()
while IFS=$'\t' read -r id config extra; do
  case "$id" in
    '#'* | '' | id) continue ;;
  esac
  [ -n "${config:-}" ] && [ -z "${extra:-}" ] || fail "$equivalent: row $id does not have exactly 2 fields"
  grep -q "^$id	" "$table" || fail "$equivalent: $id is not in $table"
  [ -f "$config" ] || fail "$equivalent: $config of $id not found"
  proofs[$id]="${proofs[$id]:+${proofs[$id]} }$config"
done < "$equivalent"

if [ ${#ids[@]} -eq 0 ]; then
  echo "no mutant of the table is enabled (units: ${units[*]:-all})"
  echo "0 passed, 0 failed"
  exit 1
fi

# a copy of the tree with its own build folder
make_copy() {
  local target=$1 entry
  rm -rf "$target"
  mkdir -p "$target"
  for entry in *; do
    case "$entry" in
      "${work%%/*}" | build | obj_dir) continue ;;
    esac
    cp -R "$entry" "$target/"
  done
}

# runs one test in a copy and prints its result line
run_test() {
  local copy=$1 test=$2 unit=$3 status=0
  awk -v name="$test" '{ sub(/#.*/, "") } $1 == name' "dv/tests/$unit.list" > "$copy/mutant.list"
  mkdir -p "$copy/build/test"
  (cd "$copy" && awk -f dv/testlist.awk /dev/null mutant.list > build/test/tests.mk)
  $make_command -C "$copy" --no-print-directory BUILD=build TEST_RUN=1 TEST_LISTS=mutant.list \
    ${MUTANT_TIMEOUT:+TEST_TIMEOUT=$MUTANT_TIMEOUT} "build/test/$test/sim.result" \
    > "$copy/make.log" 2>&1 || status=$?
  if [ -s "$copy/build/test/$test/sim.result" ]; then
    head -n 1 "$copy/build/test/$test/sim.result"
  else
    echo "FAIL no result, make exit $status"
  fi
}

# The plain tree's runs share the job pool with the mutants, and a mutant
# whose test fails on the plain tree is judged "plain test fails" afterwards,
# so that a failing test is never counted as a kill.
mkdir -p "$work"
declare -A base_unit
tests=()
for id in "${ids[@]}"; do
  case " ${tests[*]} " in
    *" ${row_test[$id]} "*) ;;
    *)
      tests+=("${row_test[$id]}")
      base_unit[${row_test[$id]}]=${row_unit[$id]}
      ;;
  esac
done

# one test on the plain tree: result and seconds into its folder
run_base() {
  local test=$1 copy=$work/base-$1 start result
  start=$(date +%s)
  make_copy "$copy"
  if [ "${base_unit[$test]}" = none ]; then
    result="FAIL test is in no dv/tests/*.list"
  else
    result=$(run_test "$copy" "$test" "${base_unit[$test]}")
  fi
  printf '%s\t%s\n' "$result" "$(($(date +%s) - start))" > "$copy/base"
}

# A testbench that goes on after its first error can write gigabytes before
# its watchdog ends it, so only the head of a long log is kept.
trim_log() {
  local log=$1
  [ -f "$log" ] && [ "$(stat -c %s "$log")" -gt 1000000 ] || return 0
  head -n 2000 "$log" > "$log.head"
  echo "(log cut after 2000 lines)" >> "$log.head"
  mv "$log.head" "$log"
}

# Proves the row's copy equivalent to the plain tree with each of its proof
# configurations (equiv.sh). A proof that errors, runs out of time or memory
# or finds a difference fails the row.
run_proofs() {
  local copy=$1 config name status
  for config in $2; do
    name=$(basename "$config" .conf)
    status=0
    (ulimit -v $((proof_memory * 1024 * 1024)) &&
      timeout "$proof_timeout" bash dv/mutants/equiv.sh "$config" "$PWD" "$copy" "$copy/proof-$name") \
      > "$copy/proof-$name.log" 2>&1 || status=$?
    if [ "$status" -eq 124 ]; then
      echo "$name timed out after $proof_timeout s"
      return 1
    fi
    if [ "$status" -ne 0 ]; then
      echo "$name failed, exit $status: $(tail -n 1 "$copy/proof-$name.log" | cut -c 1-120)"
      return 1
    fi
  done
  echo "$2"
}

# one mutant: outcome, seconds and detail into its folder
run_mutant() {
  local id=$1 copy=$work/$1 start found count target result outcome detail=
  start=$(date +%s)
  make_copy "$copy"
  target="$copy/${row_file[$id]}"
  found=
  if [ -f "$target" ]; then
    found=$(OLD=${row_old[$id]} awk -v line="${row_line[$id]}" '
      { text = $0; sub(/^[ \t]+/, "", text); sub(/[ \t]+$/, "", text) }
      text == ENVIRON["OLD"] { if (NR == line) here = NR; hits[++count] = NR }
      END { if (here) print here; else if (count == 1) print hits[1]; else print "x" count }' "$target")
  fi
  if [ -z "$found" ] || [ "${found:0:1}" = x ]; then
    outcome="line gone"
    count=${found#x}
    [ -n "$found" ] && [ "${count:-0}" -gt 1 ] && detail="the old text is on $count lines"
  else
    [ "$found" != "${row_line[$id]}" ] && detail="line moved to $found"
    NEW=${row_new[$id]} awk -v line="$found" '
      NR == line { match($0, /^[ \t]*/); $0 = substr($0, 1, RLENGTH) ENVIRON["NEW"] }
      { print }' "$target" > "$target.new"
    mv "$target.new" "$target"
    result=$(run_test "$copy" "${row_test[$id]}" "${row_unit[$id]}")
    case "$result" in
      PASS)
        outcome=survived
        if [ -n "${proofs[$id]:-}" ]; then
          if detail=$(run_proofs "$copy" "${proofs[$id]}"); then
            outcome="proved"
            detail="equivalent, proved by $detail"
          else
            outcome="proof failed"
          fi
        fi
        ;;
      "FAIL time-out"*) outcome=time-out; detail=$result ;;
      "FAIL file list"* | "FAIL no result"*) outcome="build error"; detail=$result ;;
      FAIL*)
        if grep -qE "$SIM_ERROR_LINES" "$copy/build/test/${row_test[$id]}/sim.log"; then
          outcome=killed
        else
          outcome="build error"
          detail="$result, no error line of the testbench: $(head -n 1 "$copy/build/test/${row_test[$id]}/sim.log")"
        fi
        ;;
      *) outcome="build error"; detail=$result ;;
    esac
    trim_log "$copy/build/test/${row_test[$id]}/sim.log"
  fi
  printf '%s\t%s\t%s\n' "$outcome" "$(($(date +%s) - start))" "$detail" > "$copy/outcome"
}

running=0
for job in "${tests[@]/#/base:}" "${ids[@]}"; do
  case "$job" in
    base:*) run_base "${job#base:}" & ;;
    *) run_mutant "$job" & ;;
  esac
  running=$((running + 1))
  if [ "$running" -ge "$jobs" ]; then
    wait -n || true
    running=$((running - 1))
  fi
done
wait

declare -A base_result
for test in "${tests[@]}"; do
  result="FAIL no result"
  seconds=0
  if [ -s "$work/base-$test/base" ]; then
    IFS=$'\t' read -r result seconds < "$work/base-$test/base"
  fi
  base_result[$test]=$result
  echo "plain tree, $test: $result ($seconds s)"
done

# summary
passed=0
proved=0
failed=0
unwaived=0
printf '%-6s %-14s %-8s %-32s %-20s %-16s %7s  %s\n' id unit class line test outcome seconds detail
for id in "${ids[@]}"; do
  outcome="no outcome"
  seconds=0
  detail=
  if [ -s "$work/$id/outcome" ]; then
    IFS=$'\t' read -r outcome seconds detail < "$work/$id/outcome"
  fi
  if [ "$outcome" != "line gone" ] && [ "${base_result[${row_test[$id]}]}" != PASS ]; then
    outcome="plain test fails"
    detail=${base_result[${row_test[$id]}]}
  fi
  if [ "$outcome" = killed ]; then
    passed=$((passed + 1))
    [ -n "${waiver[$id]:-}" ] && detail="${detail:+$detail, }waiver no longer needed"
    [ -n "${proofs[$id]:-}" ] && detail="${detail:+$detail, }listed as equivalent but killed"
  elif [ "$outcome" = proved ]; then
    passed=$((passed + 1))
    proved=$((proved + 1))
    [ -n "${waiver[$id]:-}" ] && detail="${detail:+$detail, }waiver no longer needed"
  else
    failed=$((failed + 1))
    if { [ "$outcome" = survived ] || [ "$outcome" = "proof failed" ]; } && [ -n "${waiver[$id]:-}" ]; then
      detail="${detail:+$detail, }waived: ${waiver[$id]}"
    else
      unwaived=$((unwaived + 1))
    fi
  fi
  printf '%-6s %-14s %-8s %-32s %-20s %-16s %7s  %s\n' "$id" "${row_unit[$id]}" "${row_class[$id]}" \
    "${row_file[$id]#rtl/}:${row_line[$id]}" "${row_test[$id]}" "$outcome" "$seconds" "$detail"
done
if [ "$skipped" -ne 0 ]; then
  echo "$skipped rows of the table belong to units that are not enabled (enabled: ${units[*]:-all}${MUTANT_IDS:+, ids: $MUTANT_IDS})"
fi
echo "$passed passed ($proved of them proved equivalent), $failed failed"
[ "$unwaived" -eq 0 ]
