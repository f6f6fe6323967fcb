rtl/acq/kg_acq_snapshot.sv
rtl/acq/kg_acq_ctrl.sv
rtl/acq/kg_acq_wipe.sv
rtl/acq/kg_acq_chip_fetch.sv
rtl/acq/kg_acq_replica.sv
rtl/acq/kg_acq_cells.sv
rtl/acq/kg_acq_readout.sv
rtl/acq/kg_acq_array.sv
rtl/acq/kg_acq_psum_mem.sv
rtl/acq/kg_acq_fft_stage.sv
rtl/acq/kg_acq_fft_twiddle.sv
rtl/acq/kg_acq_fft.sv
rtl/acq/kg_acq_power.sv
rtl/acq/kg_acq_noncoh.sv
rtl/acq/kg_acq_tracker.sv
rtl/acq/kg_acq_backend.sv
rtl/acq/kg_acq_engine.sv
