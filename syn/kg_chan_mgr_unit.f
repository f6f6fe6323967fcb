rtl/build/survey/kg_build_pkg.sv
-f rtl/kg_base.f
-f rtl/kg_macros.f
-f rtl/mgr/kg_mgr.f
syn/kg_chan_mgr_unit.sv
