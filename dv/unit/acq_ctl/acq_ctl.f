rtl/acq/kg_acq_snapshot.sv
rtl/acq/kg_acq_ctrl.sv
rtl/chk/kg_acq_chk.sv
rtl/chk/kg_acq_snapshot_chk.sv
rtl/chk/kg_acq_bind.sv
dv/unit/acq_ctl/tb_acq_array_model.sv
dv/unit/acq_ctl/tb_acq_backend_model.sv
dv/unit/acq_ctl/tb_acq_ctl.sv
