rtl/acq/kg_acq_psum_mem.sv
rtl/acq/kg_acq_fft_stage.sv
rtl/acq/kg_acq_fft_twiddle.sv
rtl/acq/kg_acq_fft.sv
rtl/acq/kg_acq_power.sv
rtl/acq/kg_acq_noncoh.sv
rtl/acq/kg_acq_tracker.sv
rtl/acq/kg_acq_backend.sv
dv/unit/acq_backend/tb_acq_backend.sv
rtl/chk/kg_acq_backend_chk.sv
rtl/chk/kg_acq_tracker_chk.sv
rtl/chk/kg_acq_backend_bind.sv
