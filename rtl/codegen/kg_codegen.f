rtl/codegen/kg_codegen_rr_pick.sv
rtl/codegen/kg_codegen_fill.sv
rtl/codegen/kg_codegen.sv
rtl/codegen/kg_code_fetch_stream.sv
rtl/codegen/kg_code_fetch.sv
