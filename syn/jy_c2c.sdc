# Jerycho-C2C timing constraints

# Clock at 400 MHz, in picoseconds
set clock_period 2500
set clock_port clk_i
create_clock -name clk -period $clock_period [get_ports $clock_port]
set_clock_uncertainty 50 [get_clocks clk]

# Port budgets: the far side keeps the rest of the cycle
set input_max [expr {0.40 * $clock_period}]
set input_min 20
set output_max [expr {0.40 * $clock_period}]
set output_min 20

# Count the port budgets from the clock at the flip-flops, as the interface specifies. The first
# flop of the power-on reset synchronizer stands for them all, since the tree keeps the flops within
# a few tens of picoseconds. While the clock is ideal both references are the same edge, so a netlist
# without that flop is timed from the clock edge alone; the layout report checks the reference.
set port_reference {}
if {![catch {get_pins {u_rst_ctrl.por_sync_q*/CLK}} reference_pins] && [llength $reference_pins] > 0} {
  set port_reference [list -reference_pin [lindex $reference_pins 0]]
}

set data_inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports $clock_port]]
set_input_delay -clock clk {*}$port_reference -max $input_max $data_inputs
set_input_delay -clock clk {*}$port_reference -min $input_min $data_inputs
set_output_delay -clock clk {*}$port_reference -max $output_max [all_outputs]
set_output_delay -clock clk {*}$port_reference -min $output_min [all_outputs]

# Drive and load at the ports
set_load 2.0 [all_outputs]

# The sideband receive wire is asynchronous and enters through the two-flop synchronizer
set_false_path -from [get_ports sb_rx_i]

# Leave the reset pins of the registers untimed until placement, because synthesis leaves
# the reset nets unbuffered. The floorplan hook of config.mk takes this exception off again.
set_false_path -to [all_registers -async_pins]
