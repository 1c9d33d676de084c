# tmr_upset.tcl WIDTH: an inverter on the D input of every bit of every copy
# of u_dut, controlled by bit [copy][bit] of the harness input upset_i
yosys -import
set width [lindex $argv 0]

# the copies are $adff cells with an asynchronous reset and $dff cells otherwise
renames -wire -suffix _flop w:u_dut.copy*_q %ci1 t:\$aldff t:\$adff t:\$dff %u %u %i

for {set copy 0} {$copy < 3} {incr copy} {
  for {set bit 0} {$bit < $width} {incr bit} {
    set ctrl upset_ctrl_${copy}_${bit}
    mutate -mode inv -module tmr_top -cell u_dut.copy${copy}_q_flop -port D -portbit $bit -ctrl $ctrl 1 1
    delete -port w:$ctrl
    connect -set $ctrl upset_i\[[expr {$copy * $width + $bit}]\]
  }
}
