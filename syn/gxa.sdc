# ASAP7 times are in ps.
set clock_period 2500
# A block without a clock port (gxa_beat_demux) is timed against a virtual
# clock of the same period, because the registers around it are on clk.
if {[llength [get_ports -quiet clk]] > 0} {
  create_clock -name clk -period $clock_period [get_ports clk]
} else {
  create_clock -name clk -period $clock_period
}

# PORT DELAYS
# Every port is registered on the far side, so data gets a fifth of the period
# at each edge of the block. The minimum input delay is the sender's fastest
# clock-to-output time and the minimum output delay is the receiver's hold.
set data_inputs [delete_from_list [all_inputs] [get_ports -quiet {clk rst_n}]]
set input_max [expr {$clock_period * 0.2}]
set input_min 40
set output_max [expr {$clock_period * 0.2}]
set output_min -20

set_input_delay -max $input_max -clock clk $data_inputs
set_input_delay -min $input_min -clock clk $data_inputs
set_output_delay -max $output_max -clock clk [all_outputs]
set_output_delay -min $output_min -clock clk [all_outputs]

# The reset comes straight from the reset synchronizer flop beside the block,
# so it arrives early and its fan-out tree gets most of the period.
if {[llength [get_ports -quiet rst_n]] > 0} {
  set_input_delay -max 150 -clock clk [get_ports rst_n]
  set_input_delay -min $input_min -clock clk [get_ports rst_n]
}

# PORT ELECTRICAL
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 1.0 [all_outputs]
