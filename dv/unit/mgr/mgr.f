-f rtl/mgr/kg_mgr.f
-f rtl/chk/kg_mgr_chk.f
dv/models/kg_tb_test_pkg.sv
dv/unit/mgr/tb_mgr_pkg.sv
dv/unit/mgr/tb_mgr.sv
