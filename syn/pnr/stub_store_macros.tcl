# Four tiles stacked in two pairs. The tiles of a pair face each other with
# their pin edges across a 60 um channel, where the address, data and hold
# buffers are placed, and the pairs meet back to back.
set tiles [lsort [lmap inst [[ord::get_db_block] getInsts] {
  if {![[$inst getMaster] isBlock]} { continue }
  $inst getName
}]]
if {[llength $tiles] != 4} {
  error "stub store: [llength $tiles] macros found, 4 expected"
}

set rows {{30 MX} {227 R0} {384 MX} {581 R0}}
foreach tile $tiles row $rows {
  lassign $row y orientation
  place_macro -macro_name $tile -location [list 48 $y] -orientation $orientation
}
