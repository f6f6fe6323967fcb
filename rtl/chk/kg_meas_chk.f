rtl/chk/kg_meas_latch_chk.sv
rtl/chk/kg_meas_latch_bind.sv
