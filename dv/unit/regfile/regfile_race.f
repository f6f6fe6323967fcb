-f rtl/regfile/kg_regfile.f
-f rtl/chk/kg_regfile_chk.f
+incdir+dv/unit/regfile
dv/unit/regfile/tb_regfile_race.sv
