rtl/build/survey/kg_build_pkg.sv
-f rtl/kg_base.f
-f rtl/kg_macros.f
-f rtl/loop/kg_loop.f
syn/kg_loop_engine_unit.sv
