rtl/loop/kg_loop_pkg.sv
rtl/loop/kg_loop_log2.sv
rtl/loop/kg_loop_cordic.sv
rtl/loop/kg_loop_divider.sv
rtl/loop/kg_loop_state.sv
rtl/loop/kg_loop_filter.sv
rtl/loop/kg_loop_cn0.sv
rtl/loop/kg_loop_coherent.sv
rtl/loop/kg_loop_sync.sv
rtl/loop/kg_loop_track.sv
rtl/loop/kg_loop_merge.sv
rtl/loop/kg_loop_record.sv
rtl/loop/kg_loop_dump_record.sv
rtl/loop/kg_loop_engine.sv
