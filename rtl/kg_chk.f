-f rtl/chk/kg_frontend_chk.f
-f rtl/chk/kg_codegen_chk.f
-f rtl/chk/kg_lane_chk.f
-f rtl/chk/kg_loop_chk.f
-f rtl/chk/kg_sync_chk.f
-f rtl/chk/kg_acq_chk.f
-f rtl/chk/kg_mgr_chk.f
-f rtl/chk/kg_meas_chk.f
-f rtl/chk/kg_dma_chk.f
-f rtl/chk/kg_regfile_chk.f
