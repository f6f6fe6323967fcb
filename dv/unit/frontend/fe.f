-f rtl/frontend/kg_frontend.f
-f rtl/chk/kg_frontend_chk.f
+incdir+dv/unit/frontend
dv/models/kg_tb_test_pkg.sv
dv/unit/frontend/tb_fe_notch_pkg.sv
dv/unit/frontend/tb_fe_pkg.sv
dv/unit/frontend/tb_fe.sv
