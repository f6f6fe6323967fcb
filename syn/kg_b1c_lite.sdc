# Lite build constraints

set core_period 3055
set sample_period 61095

# Clocks
create_clock -name clk_core -period $core_period [get_ports clk_core]
create_clock -name ant0_clk -period $sample_period [get_ports ant0_clk]

# Keep 50 ps of every core path free, the margin that synthesis must leave for the layout
set_clock_uncertainty -setup 50 [get_clocks clk_core]

# Crossing paths
# Bound every path between the core and the sample clock (the FIFO's synchronizer words and its
# storage read into the core) to one core period, so that the bits of one word reach the
# synchronizer within one core edge of each other. The clocks stay out of asynchronous groups, which
# would cut these bounds, and hold is not checked across.
foreach {launch capture} {clk_core ant0_clk ant0_clk clk_core} {
  set_max_delay -ignore_clock_latency $core_period -from [get_clocks $launch] -to [get_clocks $capture]
  set_false_path -hold -from [get_clocks $launch] -to [get_clocks $capture]
}

# Resets and time mark
# The resets are left unbuffered until placement, and the time mark arrives at any time and is read
# only through a two-flop synchronizer, so their paths are cut. Their delays keep every port under a
# delay, and relate each reset to its own clock.
set_input_delay -clock clk_core -max [expr {0.2 * $core_period}] [get_ports {rst_core_n time_mark_in}]
set_input_delay -clock clk_core -min [expr {0.02 * $core_period}] [get_ports {rst_core_n time_mark_in}]
set_input_delay -clock ant0_clk -max [expr {0.2 * $sample_period}] [get_ports ant0_rst_n]
set_input_delay -clock ant0_clk -min [expr {0.02 * $sample_period}] [get_ports ant0_rst_n]
set_false_path -from [get_ports {rst_core_n ant0_rst_n time_mark_in}]

# Antenna sign and magnitude
set sample_ports [get_ports {ant0_sign ant0_mag}]
set_input_delay -clock ant0_clk -max [expr {0.4 * $sample_period}] $sample_ports
set_input_delay -clock ant0_clk -min [expr {0.05 * $sample_period}] $sample_ports

# AXI, register bus, gain, 1PPS and interrupt take a fifth of the core period on each side
set core_inputs [get_ports {m_axi_awready m_axi_wready m_axi_bvalid m_axi_bid* m_axi_bresp* s_axil_awvalid
  s_axil_awaddr* s_axil_awprot* s_axil_wvalid s_axil_wdata* s_axil_wstrb* s_axil_bready s_axil_arvalid
  s_axil_araddr* s_axil_arprot* s_axil_rready}]
set_input_delay -clock clk_core -max [expr {0.2 * $core_period}] $core_inputs
set_input_delay -clock clk_core -min [expr {0.02 * $core_period}] $core_inputs
set_output_delay -clock clk_core -max [expr {0.2 * $core_period}] [all_outputs]
set_output_delay -clock clk_core -min [expr {0.02 * $core_period}] [all_outputs]
