# One line of result for a unit from its figures. Every figure must be
# present and read as a number, and the unit fails on an unrouted net, a
# wiring fault, a DRC violation or negative slack at either corner. The
# margins are printed from the slow corner's run.
BEGIN {
  split("cells nets unrouted wiring_faults drc", names, " ")
  for (i in names) {
    needed[names[i]] = 1
  }
  split("setup_wns setup_tns hold_wns hold_tns", kinds, " ")
  for (i in kinds) {
    needed[kinds[i] " WC"] = 1
    needed[kinds[i] " BC"] = 1
  }

  # clock margins of the SDC, which both corners must have read
  split("uncertainty_setup uncertainty_hold clock_transition", margins, " ")
  for (i in margins) {
    needed[margins[i] " WC"] = 1
    needed[margins[i] " BC"] = 1
  }
}

{
  value = $NF
  name = $1
  for (i = 2; i < NF; i++) {
    name = name " " $i
  }
  if (!(name in needed)) {
    next
  }
  if (value !~ /^-?[0-9]+(\.[0-9]+)?$/) {
    problems = problems " unreadable:" name
    next
  }
  seen[name] = value
}

END {
  for (name in needed) {
    if (!(name in seen)) {
      problems = problems " missing:" name
    }
  }
  for (name in seen) {
    if (name ~ /^(unrouted|wiring_faults|drc)$/ && seen[name] > 0) {
      problems = problems " " name
    }
    if (name ~ /_(wns|tns) / && seen[name] < 0) {
      problems = problems " " name
    }
  }
  verdict = problems == "" ? "PASS" : "FAIL"
  printf "%s %s cells %s nets %s unrouted %s drc %s", unit, verdict, seen["cells"], seen["nets"], seen["unrouted"], seen["drc"]
  for (i = 1; i <= 4; i++) {
    printf " %s %s/%s", kinds[i], seen[kinds[i] " WC"], seen[kinds[i] " BC"]
  }
  printf " uncertainty %s/%s transition %s", seen["uncertainty_setup WC"], seen["uncertainty_hold WC"], seen["clock_transition WC"]
  if (problems != "") {
    sub(/^ /, "", problems)
    printf " (%s)", problems
  }
  printf "\n"
  exit problems != ""
}
