rtl/mgr/kg_mgr_first_set.sv
rtl/mgr/kg_mgr_handoff.sv
rtl/mgr/kg_mgr_events.sv
rtl/mgr/kg_mgr_jobs.sv
rtl/mgr/kg_mgr_result.sv
rtl/mgr/kg_mgr_reacq_job.sv
rtl/mgr/kg_mgr_cmd.sv
rtl/mgr/kg_chan_mgr.sv
rtl/mgr/kg_timing.sv
