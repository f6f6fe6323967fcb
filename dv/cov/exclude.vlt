`verilator_config

// Testbenches and models are not design
coverage_off -file "*dv/*"

// Bound checkers hold assertions and cover properties, and their cover properties are counted
coverage_off -file "*rtl/chk/*"

// Behavioral models of the memory macros, which layout replaces with the macros themselves
coverage_off -file "*rtl/macros/*"

// The functions that choose the macro tiling run only at elaboration
coverage_off -file "*rtl/common/kg_ram_1p.sv" -lines 27-59
