# Turns the test lists into make variables. A line is
#   name top filelist seed [plusargs...]
# and # starts a comment. The seed must be above zero, because a seed of
# zero makes Verilator draw its own. Each Verilator build waits for the one
# that came slots builds before it, so that no more than slots run at once.

function fail(message) {
  printf "%s:%d: %s\n", FILENAME, FNR, message > "/dev/stderr"
  failed = 1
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
  print "TESTS += " $1
  print $1 ".top := " $2
  print $1 ".flist := " $3
  print $1 ".seed := " $4
  print $1 ".args :=" args
  print $1 ".build := " key
  if (!(key in builds)) {
    builds[key] = ++build_count
    keys[build_count] = key
    print "BUILD_KEYS += " key
    print "build." key ".top := " $2
    print "build." key ".flist := " $3
    if (slots > 0 && build_count > slots) {
      print "build." key ".after := " keys[build_count - slots]
    }
  }
}

END {
  exit failed
}
