-f rtl/codegen/kg_codegen.f
-f rtl/chk/kg_codegen_chk.f
+incdir+dv/unit/codegen
dv/models/kg_tb_test_pkg.sv
dv/unit/codegen/tb_codegen_pkg.sv
dv/unit/codegen/tb_codegen_lane.sv
dv/unit/codegen/tb_codegen_side_clients.sv
dv/unit/codegen/tb_codegen_lanes.sv
dv/unit/codegen/tb_codegen_harness.sv
dv/unit/codegen/tb_codegen.sv
