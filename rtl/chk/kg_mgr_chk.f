rtl/chk/kg_mgr_chk.sv
rtl/chk/kg_mgr_cmd_chk.sv
rtl/chk/kg_mgr_jobs_chk.sv
rtl/chk/kg_mgr_timing_chk.sv
rtl/chk/kg_mgr_bind.sv
rtl/chk/kg_mgr_jobs_bind.sv
