-f rtl/frontend/kg_frontend.f
-f rtl/chk/kg_frontend_chk.f
+incdir+dv/unit/frontend
dv/unit/frontend/tb_fe_pkg.sv
dv/unit/frontend/tb_fe_realign.sv
