+incdir+dv/models
dv/models/kg_regs_dpi.c
dv/models/kg_tb_test_pkg.sv
dv/models/kg_tb_pkg.sv
dv/models/kg_antenna_source.sv
dv/models/kg_axi_mem_slave.sv
dv/models/kg_axil_host.sv
dv/models/kg_time_mark_source.sv
dv/tb/kg_tb_dut.sv
dv/tb/kg_tb_env.sv
