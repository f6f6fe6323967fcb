-f rtl/regfile/kg_regfile.f
-f rtl/chk/kg_regfile_chk.f
+incdir+dv/unit/regfile
dv/models/kg_tb_test_pkg.sv
dv/unit/regfile/kg_regfile_header_dpi.c
dv/unit/regfile/tb_regfile.sv
