-f rtl/meas/kg_meas.f
-f rtl/chk/kg_meas_chk.f
+incdir+dv/unit/meas
dv/models/kg_tb_test_pkg.sv
dv/unit/meas/tb_meas.sv
