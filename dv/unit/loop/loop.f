-f rtl/loop/kg_loop.f
-f rtl/chk/kg_loop_chk.f
+incdir+dv/unit/loop
dv/models/kg_tb_test_pkg.sv
dv/unit/loop/kg_loop_tb_pkg.sv
dv/unit/loop/kg_loop_tb_env.sv
dv/unit/loop/tb_loop.sv
