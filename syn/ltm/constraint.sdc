# CLOCK
# The period is in picoseconds (575 MHz).
set clk_period 1739
create_clock -name core_clock -period $clk_period [get_ports clk]

# PORTS
# Every port gets its own minimum and maximum delay, a fifth and a tenth of the period.
set in_ports [all_inputs -no_clocks]
set out_ports [all_outputs]
set_input_delay -max [expr {$clk_period * 0.2}] -clock core_clock $in_ports
set_input_delay -min [expr {$clk_period * 0.1}] -clock core_clock $in_ports
set_output_delay -max [expr {$clk_period * 0.2}] -clock core_clock $out_ports
set_output_delay -min [expr {$clk_period * 0.1}] -clock core_clock $out_ports
