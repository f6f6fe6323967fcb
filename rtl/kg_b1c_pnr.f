rtl/build/pnr/kg_build_pkg.sv
-f rtl/kg_base.f
-f rtl/kg_units.f
rtl/top/kg_b1c_survey.sv
