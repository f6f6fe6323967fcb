-f rtl/mgr/kg_mgr.f
-f rtl/chk/kg_mgr_chk.f
dv/models/kg_time_mark_source.sv
dv/unit/timing/tb_timing.sv
