# DMA unit constraints

set core_period 3055

create_clock -name clk_core -period $core_period [get_ports clk]

# Every port is registered in the wrapper, and reset is left untimed as in the full build
set_false_path -from [get_ports rst_n]
