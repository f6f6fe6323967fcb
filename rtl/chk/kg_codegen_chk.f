rtl/chk/kg_codegen_chk.sv
rtl/chk/kg_codegen_fetch_chk.sv
rtl/chk/kg_codegen_stream_chk.sv
rtl/chk/kg_codegen_bind.sv
