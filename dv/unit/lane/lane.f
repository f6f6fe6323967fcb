+incdir+dv/unit/lane
-f rtl/codegen/kg_codegen.f
-f rtl/lane/kg_lane.f
-f rtl/chk/kg_codegen_chk.f
-f rtl/chk/kg_lane_chk.f
dv/models/kg_tb_test_pkg.sv
dv/unit/lane/tb_lane.sv
