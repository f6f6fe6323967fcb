-f rtl/meas/kg_meas.f
-f rtl/chk/kg_meas_chk.f
dv/unit/meas/tb_meas_latch.sv
