-f rtl/kg_units.f
-f rtl/kg_chk.f
