function unit_name(instance) {
  return (instance in module) ? module[instance] : instance
}

# unit of a start point, "input" for a port of the top
function start_unit(name,    instance, best) {
  if (index(name, "/") == 0) {
    return "input"
  }
  best = ""
  for (instance in module) {
    if (index(name, instance "/") == 1 && length(instance) > length(best)) {
      best = instance
    }
  }
  return (best == "") ? "glue" : best
}

function fail(text) {
  print "boundaries: " text > "/dev/stderr"
  failed = 1
  exit 1
}

$1 == "unit" && NF == 7 {
  module[$2] = $3
  units++
  next
}

$1 == "outside" && NF == 3 {
  next
}

$1 == "path" && NF == 7 {
  pair = $2 SUBSEP $4
  bus = $2 SUBSEP $3 SUBSEP $4
  slack = $5 + 0
  paths++
  if (!(pair in pair_worst) || slack < pair_worst[pair]) {
    pair_worst[pair] = slack
  }
  if (!(bus in bus_worst) || slack < bus_worst[bus]) {
    bus_worst[bus] = slack
  }
  bus_count[bus]++
  if (slack < 0) {
    bus_failing[bus]++
    if (!((pair, $6) in failing_end)) {
      failing_end[pair, $6] = 1
      pair_failing[pair]++
    }
  }
  if (!((pair, $6) in seen_end)) {
    seen_end[pair, $6] = 1
    pair_count[pair]++
  }
  if (start_unit($7) != $2 && !((pair, $6) in passing_end)) {
    passing_end[pair, $6] = 1
    pair_passing[pair]++
  }
  next
}

$1 == "worst" && NF == 9 {
  bus = $2 SUBSEP $3 SUBSEP $4
  worst_start[bus] = $7
  worst_end[bus] = $6
  worst_route[bus] = $8
  worst_ports[bus] = $9
  next
}

$1 == "end" && NF == 5 {
  ended = 1
  next
}

{
  fail("unread line " NR ": " $0)
}

END {
  if (failed) {
    exit 1
  }
  if (!ended) {
    fail("the run did not finish its report")
  }
  if (!units) {
    fail("no unit was kept")
  }
  if (!paths) {
    fail("no path crosses a unit boundary, which points to a failed query")
  }

  # interfaces, worst first
  count = 0
  for (pair in pair_worst) {
    order[++count] = pair
  }
  for (i = 2; i <= count; i++) {
    for (j = i; j > 1 && pair_worst[order[j]] < pair_worst[order[j - 1]]; j--) {
      swap = order[j]
      order[j] = order[j - 1]
      order[j - 1] = swap
    }
  }

  print "Endpoints of paths that leave a unit by an output port and end in another unit in"
  print "the same clock. Passing endpoints are reached from outside the driving unit, so their"
  print "paths run through it.\n"
  printf "%-18s %-18s %12s %9s %9s %9s\n", "from", "to", "worst ps", "failing", "endpoints", "passing"
  total_failing = 0
  for (i = 1; i <= count; i++) {
    split(order[i], key, SUBSEP)
    printf "%-18s %-18s %12.1f %9d %9d %9d\n", unit_name(key[1]), unit_name(key[2]), \
      pair_worst[order[i]], pair_failing[order[i]], pair_count[order[i]], pair_passing[order[i]]
    total_failing += pair_failing[order[i]]
  }
  printf "\n%d interfaces, %d failing endpoints counted once per interface\n", count, total_failing

  for (i = 1; i <= count; i++) {
    split(order[i], key, SUBSEP)
    printf "\n%s to %s\n", unit_name(key[1]), unit_name(key[2])
    buses = 0
    for (bus in bus_worst) {
      split(bus, part, SUBSEP)
      if (part[1] == key[1] && part[3] == key[2]) {
        listed[++buses] = bus
      }
    }
    for (b = 2; b <= buses; b++) {
      for (c = b; c > 1 && bus_worst[listed[c]] < bus_worst[listed[c - 1]]; c--) {
        swap = listed[c]
        listed[c] = listed[c - 1]
        listed[c - 1] = swap
      }
    }
    for (b = 1; b <= buses; b++) {
      bus = listed[b]
      split(bus, part, SUBSEP)
      printf "  %-24s %10.1f ps %6d failing of %6d\n", part[2], bus_worst[bus], bus_failing[bus], \
        bus_count[bus]
      if (bus in worst_start) {
        printf "    from %s\n    to   %s\n    through %s\n", worst_start[bus], worst_end[bus], \
          worst_ports[bus]
        hops = split(worst_route[bus], hop, ">")
        route = unit_name(hop[1])
        for (h = 2; h <= hops; h++) {
          route = route " > " unit_name(hop[h])
        }
        printf "    units %s\n", route
      }
    }
  }
}
