# Survey build constraints

set core_period 3055
set sample_period 24438

# Clocks
create_clock -name clk_core -period $core_period [get_ports clk_core]
create_clock -name ant0_clk -period $sample_period [get_ports ant0_clk]
create_clock -name ant1_clk -period $sample_period [get_ports ant1_clk]

# Keep 50 ps of every core path free, the margin that synthesis must leave for the layout
set_clock_uncertainty -setup 50 [get_clocks clk_core]

# Crossing paths
# Bound every path between the core and a sample clock (each FIFO's synchronizer words and its
# storage read into the core) to one core period, so that the bits of one word reach the
# synchronizer within one core edge of each other. The clocks stay out of asynchronous groups, which
# would cut these bounds, and hold is not checked across.
foreach antenna {0 1} {
  foreach {launch capture} [list clk_core ant${antenna}_clk ant${antenna}_clk clk_core] {
    set_max_delay -ignore_clock_latency $core_period -from [get_clocks $launch] -to [get_clocks $capture]
    set_false_path -hold -from [get_clocks $launch] -to [get_clocks $capture]
  }
}

# Antenna clocks share no path
set_false_path -from [get_clocks ant0_clk] -to [get_clocks ant1_clk]
set_false_path -from [get_clocks ant1_clk] -to [get_clocks ant0_clk]

# Resets are left unbuffered until placement, so only data pins are timed here
set_false_path -from [get_ports {rst_core_n ant0_rst_n ant1_rst_n}]

# Antenna sample buses
foreach antenna {0 1} {
  set sample_ports [get_ports "ant${antenna}_i* ant${antenna}_q*"]
  set_input_delay -clock ant${antenna}_clk -max [expr {0.4 * $sample_period}] $sample_ports
  set_input_delay -clock ant${antenna}_clk -min [expr {0.05 * $sample_period}] $sample_ports
}

# AXI, register bus, gains and interrupt take a fifth of the core period on each side
set core_inputs [get_ports {m_axi_awready m_axi_wready m_axi_bvalid m_axi_bid* m_axi_bresp* s_axil_awvalid
  s_axil_awaddr* s_axil_awprot* s_axil_wvalid s_axil_wdata* s_axil_wstrb* s_axil_bready s_axil_arvalid
  s_axil_araddr* s_axil_arprot* s_axil_rready}]
set_input_delay -clock clk_core -max [expr {0.2 * $core_period}] $core_inputs
set_input_delay -clock clk_core -min [expr {0.02 * $core_period}] $core_inputs
set_output_delay -clock clk_core -max [expr {0.2 * $core_period}] [all_outputs]
set_output_delay -clock clk_core -min [expr {0.02 * $core_period}] [all_outputs]
