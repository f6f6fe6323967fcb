-f rtl/codegen/kg_codegen.f
-f rtl/chk/kg_codegen_chk.f
-f rtl/acq/kg_acq.f
dv/unit/acq/tb_acq.sv
