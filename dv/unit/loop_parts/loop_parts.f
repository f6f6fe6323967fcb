-f rtl/loop/kg_loop.f
+incdir+dv/unit/loop_parts
dv/models/kg_tb_test_pkg.sv
dv/unit/loop_parts/tb_loop_parts.sv
