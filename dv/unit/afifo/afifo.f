rtl/common/kg_async_fifo.sv
rtl/chk/kg_async_fifo_chk.sv
rtl/chk/kg_async_fifo_bind.sv
+incdir+dv/models
+incdir+dv/unit/afifo
dv/models/kg_tb_test_pkg.sv
dv/models/kg_sync_skew.sv
dv/models/kg_sync_skew_bind.sv
dv/unit/afifo/tb_afifo.sv
