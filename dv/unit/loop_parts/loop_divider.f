-f rtl/loop/kg_loop.f
dv/unit/loop_parts/tb_loop_divider.sv
