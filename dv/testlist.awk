# Turns the test lists into make variables. A line is
#   name top filelist seed [plusargs...]
# and # starts a comment. The seed must be above zero, because a seed of
# zero makes Verilator draw its own.
#
# Each test runs in one simulator of tools: Verilator, whose runs give the
# coverage, or the event simulator for a top in sim_only, whose Verilator
# model is not built by default. Either takes the other when tools lacks
# it. With both set, every test runs in every simulator of tools.
#
# Verilator builds are ordered by the number of tests that run on them,
# largest first, because the testbench with the most tests is also the one
# whose model takes longest to compile. Each build waits for the one that
# came slots builds before it, so that no more than slots run at once. Only
# builds that a test runs on in Verilator are chained. The first of them is
# marked, so that it can compile with more jobs. TESTS lists the tests of the
# larger builds first.

function fail(message) {
  printf "%s:%d: %s\n", FILENAME, FNR, message > "/dev/stderr"
  failed = 1
}

BEGIN {
  split(tools, tool_list)
  for (i in tool_list) {
    if (tool_list[i] == "verilator") {
      verilator = 1
    } else if (tool_list[i] == "sim") {
      simulator = 1
    } else {
      fail("unknown simulator " tool_list[i] " in TEST_TOOLS")
    }
  }
  split(sim_only, sim_only_list)
  for (i in sim_only_list) {
    is_sim_only[sim_only_list[i]] = 1
  }
}

{
  sub(/(^|[ \t])#.*/, "")
}

NF == 0 {
  next
}

NF < 4 {
  fail("expected: name top filelist seed [plusargs...]")
  next
}

$1 !~ /^[A-Za-z0-9_]+$/ {
  fail("test name " $1 " holds characters other than letters, digits and _")
  next
}

$1 in where {
  fail("test " $1 " is also listed at " where[$1])
  next
}

$4 !~ /^[0-9]+$/ || $4 + 0 == 0 {
  fail("seed " $4 " of test " $1 " is not a positive integer")
  next
}

{
  where[$1] = FILENAME ":" FNR
  args = ""
  for (i = 5; i <= NF; i++) {
    args = args " " $i
  }
  gsub(/\$/, "$$", args)
  key = $2 "__" $3
  gsub(/[^A-Za-z0-9_]/, "_", key)
  test_count++
  names[test_count] = $1
  test_key[test_count] = key
  print $1 ".top := " $2
  print $1 ".flist := " $3
  print $1 ".seed := " $4
  print $1 ".args :=" args
  print $1 ".build := " key
  if (both) {
    runs = tools
  } else if (($2 in is_sim_only && simulator) || !verilator) {
    runs = "sim"
  } else {
    runs = "verilator"
  }
  print $1 ".tools := " runs
  in_verilator = runs ~ /verilator/
  if (!(key in uses)) {
    keys[++build_count] = key
    print "BUILD_KEYS += " key
    print "build." key ".top := " $2
    print "build." key ".flist := " $3
  }
  if (in_verilator) {
    run[key] = 1
  }
  uses[key]++
}

END {
  # stable sort of the builds, most tests first
  for (i = 2; i <= build_count; i++) {
    key = keys[i]
    for (j = i - 1; j >= 1 && uses[keys[j]] < uses[key]; j--) {
      keys[j + 1] = keys[j]
    }
    keys[j + 1] = key
  }

  chained = 0
  for (i = 1; i <= build_count; i++) {
    key = keys[i]
    if (run[key]) {
      chain[++chained] = key
      print "RUN_BUILDS += " key
      if (chained == 1) {
        print "build." key ".first := 1"
      }
      if (slots > 0 && chained > slots) {
        print "build." key ".after := " chain[chained - slots]
      }
    }
  }

  for (i = 1; i <= build_count; i++) {
    for (j = 1; j <= test_count; j++) {
      if (test_key[j] == keys[i]) {
        print "TESTS += " names[j]
      }
    }
  }
  exit failed
}
