-f rtl/kg_base.f
-f rtl/kg_macros.f
rtl/chk/kg_sync_fifo_chk.sv
rtl/chk/kg_common_bind.sv
