# Trace buffer banks in four pairs of macro columns. Every macro has its pins
# on one side, so the two macros of a bank face each other across a channel
# that holds the bank's logic, and the columns of two neighbouring pairs meet
# back to back. A band across the middle is left for the control and the
# port registers.

set macro_width   33.25
set macro_height  84.0
set channel       20.0
set pair_gap      4.0
set row_gap       4.0
set band          30.0
set margin        10.0

proc bank_row_y {row} {
  global macro_height row_gap band margin
  set y [expr {$margin + $row * ($macro_height + $row_gap)}]
  if {$row >= 2} {
    set y [expr {$y - $row_gap + $band}]
  }
  return $y
}

foreach inst [[ord::get_db_block] getInsts] {
  if {[[$inst getMaster] getName] ne "fakeram7_256x256"} {
    continue
  }
  if {![regexp {g_bank\\?\[(\d+)\\?\].*g_column\\?\[(\d+)\\?\]} [$inst getName] -> bank column]} {
    error "macro [$inst getName] has no bank and column in its name"
  }
  set pair [expr {$bank / 4}]
  set row  [expr {$bank % 4}]
  set x [expr {$margin + $pair * (2 * $macro_width + $channel + $pair_gap)}]
  if {$column == 0} {
    set orientation MY
  } else {
    set x [expr {$x + $macro_width + $channel}]
    set orientation R0
  }
  place_macro -macro_name [$inst getName] -location [list $x [bank_row_y $row]] \
    -orientation $orientation
}
