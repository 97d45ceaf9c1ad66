# Writes a module with the signal ports of each macro of the LEF files read,
# for tools that check the design around a macro without a model of it.

function flush_macro(    i, name, width, last) {
  last = 0
  for (i = 1; i <= count; i++) {
    if (!(order[i] in supply)) {
      last = i
    }
  }
  printf "(* blackbox *)\nmodule %s (\n", macro
  for (i = 1; i <= count; i++) {
    name = order[i]
    if (name in supply) {
      continue
    }
    width = (name in msb) ? sprintf(" [%d:0]", msb[name]) : ""
    printf "  %s logic%s %s%s\n", direction[name], width, name, i < last ? "," : ""
  }
  printf ");\nendmodule\n\n"
  macro = ""
}

$1 == "PROPERTYDEFINITIONS" {
  in_properties = 1
}

$1 == "END" && $2 == "PROPERTYDEFINITIONS" {
  in_properties = 0
}

$1 == "MACRO" && !in_properties {
  macro = $2
  count = 0
  split("", order)
  split("", msb)
  split("", direction)
  split("", supply)
}

$1 == "PIN" && macro != "" {
  pin = $2
  base = pin
  sub(/\[.*/, "", base)
  if (!(base in direction)) {
    order[++count] = base
    direction[base] = "input"
  }
  if (pin ~ /\[[0-9]+\]$/) {
    bit = substr(pin, length(base) + 2) + 0
    if (!(base in msb) || bit > msb[base]) {
      msb[base] = bit
    }
  }
}

$1 == "DIRECTION" && pin != "" {
  direction[base] = ($2 == "OUTPUT") ? "output" : "input"
}

$1 == "USE" && ($2 == "POWER" || $2 == "GROUND") && pin != "" {
  supply[base] = 1
}

$1 == "END" && pin != "" && $2 == pin {
  pin = ""
}

$1 == "END" && macro != "" && $2 == macro {
  flush_macro()
}
