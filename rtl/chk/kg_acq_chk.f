rtl/chk/kg_acq_chk.sv
rtl/chk/kg_acq_snapshot_chk.sv
rtl/chk/kg_acq_bind.sv
rtl/chk/kg_acq_array_chk.sv
rtl/chk/kg_acq_fetch_chk.sv
rtl/chk/kg_acq_array_bind.sv
rtl/chk/kg_acq_backend_chk.sv
rtl/chk/kg_acq_tracker_chk.sv
rtl/chk/kg_acq_backend_bind.sv
