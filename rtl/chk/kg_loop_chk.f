rtl/chk/kg_loop_engine_chk.sv
rtl/chk/kg_loop_bind.sv
