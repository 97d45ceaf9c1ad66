#!/bin/sh
# usage: TEST_RUNS="TEST:TOOL[+TOOL]..." VERILATOR_BUILDS="DIR..." \
#   test_summary.sh RESULT_DIR KNOWN_ISSUES TEST...
# Each test is judged by the simulators that TEST_RUNS gives it (sim or
# verilator), and passes when every one of its runs passed.
# Prints a line for each Verilator build and each test, with their wall
# times, and the totals. Exits 1 when a test that is not a known issue
# failed, or when there was no test to run.

results=$1
known=$2
shift 2

reason_of() {
  [ -f "$known" ] || return 0
  awk -v name="$1" '$1 == name { sub(/^[ \t]*[^ \t]+[ \t]*/, ""); print; exit }' "$known"
}

result_of() {
  if [ -s "$1" ]; then
    head -n 1 "$1"
  else
    echo "FAIL no result"
  fi
}

# wall and CPU time of a run, from the second line of its result file
seconds_of() {
  [ -f "$1" ] && sed -n 's/^seconds \([0-9]*\) cpu \([0-9]*\).*$/\1 s (cpu \2 s)/p' "$1" | head -n 1
}

for build in ${VERILATOR_BUILDS:-}; do
  times=$(sed -n 's/^seconds \([0-9]*\) cpu \([0-9]*\) verilate \([0-9]*\)$/\1 s, cpu \2 s, verilation \3 s/p' \
    "$build/build.result" 2> /dev/null)
  echo "build $(basename "$build"): $(result_of "$build/build.result")${times:+ ($times)}"
done

tools_of() {
  for run in ${TEST_RUNS:-}; do
    case $run in
      "$1:"*) echo "${run#*:}" | tr + ' '; return ;;
    esac
  done
}

passed=0
failed=0
unexpected=0
for test in "$@"; do
  simulator="not run"
  verilator="not run"
  all=PASS
  test_tools=$(tools_of "$test")
  [ -n "$test_tools" ] || all=FAIL
  case " $test_tools " in
    *" sim "*)
      simulator=$(result_of "$results/$test/sim.result")
      [ "$simulator" = PASS ] || all=FAIL ;;
  esac
  case " $test_tools " in
    *" verilator "*)
      verilator=$(result_of "$results/$test/verilator.result")
      [ "$verilator" = PASS ] || all=FAIL ;;
  esac
  times=
  for tool in $test_tools; do
    case $tool in
      sim) seconds=$(seconds_of "$results/$test/sim.result"); name=simulator ;;
      *) seconds=$(seconds_of "$results/$test/$tool.result"); name=$tool ;;
    esac
    [ -n "$seconds" ] && times="${times:+$times, }$name $seconds"
  done
  times=${times:+ [$times]}
  reason=$(reason_of "$test")
  if [ "$all" = PASS ]; then
    passed=$((passed + 1))
    if [ -n "$reason" ]; then
      echo "PASS $test (listed as a known issue: $reason)$times"
    else
      echo "PASS $test$times"
    fi
  else
    failed=$((failed + 1))
    detail="simulator: $simulator, verilator: $verilator"
    if [ -n "$reason" ]; then
      echo "FAIL $test ($detail)$times known issue: $reason"
    else
      unexpected=$((unexpected + 1))
      echo "FAIL $test ($detail)$times"
    fi
  fi
done

if [ -f "$known" ]; then
  for name in $(awk '!/^[ \t]*(#|$)/ && $1 !~ /:/ { print $1 }' "$known"); do
    case " $* " in
      *" $name "*) ;;
      *) echo "known issue $name names no listed test" ;;
    esac
  done
fi

if [ $# -eq 0 ]; then
  echo "no test is listed in dv/tests/*.list"
  unexpected=1
fi
echo "$passed passed, $failed failed"
[ "$unexpected" -eq 0 ]
