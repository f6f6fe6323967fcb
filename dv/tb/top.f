--timescale 1ps/1ps
+incdir+dv/tb
-f rtl/kg_core.f
rtl/top/kg_b1c_survey.sv
rtl/top/kg_b1c_lite.sv
-f dv/tb/kg_tb_common.f
dv/tb/kg_update_watch_pkg.sv
dv/tb/kg_update_watch.sv
dv/tb/kg_update_watch_bind.sv
dv/tb/tb_top.sv
