rtl/common/kg_async_fifo.sv
rtl/frontend/kg_fe_notch_pkg.sv
rtl/frontend/kg_fe_decim_taps.sv
rtl/frontend/kg_fe_dc_remove.sv
rtl/frontend/kg_fe_agc.sv
rtl/frontend/kg_fe_decimator.sv
rtl/frontend/kg_fe_notch_dot.sv
rtl/frontend/kg_fe_notch_section.sv
rtl/frontend/kg_fe_notch_engage.sv
rtl/frontend/kg_fe_requant.sv
rtl/frontend/kg_fe_notch.sv
rtl/frontend/kg_frontend.sv
rtl/frontend/kg_slot_timer.sv
rtl/frontend/kg_sample_front.sv
