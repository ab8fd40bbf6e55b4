# Oribi-MACsec block constraints

set clk_period 2500
set clk_port [get_ports clk]
create_clock -name clk -period $clk_period $clk_port

# Bound every port except the clock
set data_inputs [delete_from_list [all_inputs] $clk_port]
set data_outputs [all_outputs]

# Budget a fifth of the period outside the block
set io_max [expr {$clk_period * 0.2}]
set io_min 50

set_input_delay -max $io_max -clock clk $data_inputs
set_input_delay -min $io_min -clock clk $data_inputs
set_output_delay -max $io_max -clock clk $data_outputs
set_output_delay -min $io_min -clock clk $data_outputs

# Inputs that a cut-out sibling drives from its own flip-flops (a block row's
# ORB_CUT_INPUTS, a port name pattern). That sibling is clocked by the same
# tree, so these inputs launch at the clock's arrival inside the block: their
# delays are taken from the clock at a clock pin of the block, a RAM macro's
# where the block has one, instead of from the ideal clock at the port.
if {[info exists ::env(ORB_CUT_INPUTS)] && $::env(ORB_CUT_INPUTS) ne ""} {
  set cut_inputs [get_ports -quiet -filter "direction == input" $::env(ORB_CUT_INPUTS)]
  set ref_cells [get_cells -quiet -hierarchical -filter "ref_name =~ fakeram*"]
  if {[llength $ref_cells] > 0} {
    set ref_pin [get_pins -quiet [get_full_name [lindex $ref_cells 0]]/clk]
  } else {
    set ref_pin [lindex [all_registers -edge_triggered -clock_pins] 0]
  }
  if {[llength $cut_inputs] > 0 && [llength $ref_pin] > 0} {
    set_input_delay -max $io_max -clock clk -reference_pin $ref_pin $cut_inputs
    set_input_delay -min $io_min -clock clk -reference_pin $ref_pin $cut_inputs
  }
}
