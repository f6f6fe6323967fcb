-f rtl/frontend/kg_frontend.f
-f rtl/codegen/kg_codegen.f
-f rtl/lane/kg_lane.f
-f rtl/loop/kg_loop.f
-f rtl/sync/kg_sync.f
-f rtl/acq/kg_acq.f
-f rtl/mgr/kg_mgr.f
-f rtl/meas/kg_meas.f
-f rtl/dma/kg_dma.f
-f rtl/regfile/kg_regfile.f
rtl/top/kg_b1c_core.sv
