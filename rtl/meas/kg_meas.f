rtl/meas/kg_meas_latch.sv
