# Runs at the end of clock tree synthesis. The insertion delay printed here is the figure a block
# takes as ANT_PORT_LATENCY in syn/blocks.

# CLOCK INSERTION DELAY
set_propagated_clock [get_clocks core_clock]
foreach name $::env(CORNERS) {
  puts "clock insertion delay at $name"
  report_clock_latency -clocks [get_clocks core_clock] -scenes $name -digits 1
}
