-f rtl/mgr/kg_mgr.f
-f rtl/chk/kg_mgr_chk.f
+incdir+dv/unit/mgr
dv/unit/mgr/tb_mgr_pkg.sv
dv/unit/mgr/tb_mgr_handoff.sv
