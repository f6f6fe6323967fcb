rtl/chk/kg_async_fifo_chk.sv
rtl/chk/kg_async_fifo_bind.sv
rtl/chk/kg_frontend_chk.sv
rtl/chk/kg_frontend_blank_chk.sv
rtl/chk/kg_sample_front_chk.sv
rtl/chk/kg_fe_notch_chk.sv
rtl/chk/kg_fe_notch_engage_chk.sv
rtl/chk/kg_fe_notch_event_chk.sv
rtl/chk/kg_fe_notch_section_chk.sv
rtl/chk/kg_frontend_bind.sv
rtl/chk/kg_fe_notch_bind.sv
