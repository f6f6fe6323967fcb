rtl/build/survey/kg_build_pkg.sv
-f rtl/kg_base.f
-f rtl/frontend/kg_frontend.f
syn/kg_fe_notch_unit.sv
