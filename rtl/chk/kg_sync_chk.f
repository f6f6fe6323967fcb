rtl/chk/kg_sync_chk.sv
rtl/chk/kg_sync_bind.sv
