-f rtl/codegen/kg_codegen.f
-f rtl/chk/kg_codegen_chk.f
dv/unit/codegen/tb_codegen_pkg.sv
dv/unit/codegen/tb_codegen_lane.sv
dv/unit/codegen/tb_codegen_harness.sv
dv/unit/codegen/tb_codegen_fetch_jump.sv
