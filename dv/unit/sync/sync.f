-f rtl/codegen/kg_codegen.f
-f rtl/chk/kg_codegen_chk.f
-f rtl/sync/kg_sync.f
-f rtl/chk/kg_sync_chk.f
dv/unit/codegen/tb_codegen_pkg.sv
dv/unit/codegen/tb_codegen_lane.sv
dv/unit/codegen/tb_codegen_side_clients.sv
dv/unit/codegen/tb_codegen_lanes.sv
dv/unit/sync/tb_sync.sv
