# Timing slices of the score unit, ASAP7 slow corner, times in ps.
set clock_period 2500
create_clock -name clk -period $clock_period [get_ports clk]

# Slice inputs come from flops or RAM outputs of the neighbouring stage and
# outputs go to flops, so a fifth of the period is kept on each side.
set io_delay [expr {$clock_period * 0.2}]
set data_inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports clk]]
set_input_delay $io_delay -clock clk $data_inputs
set_output_delay $io_delay -clock clk [all_outputs]
