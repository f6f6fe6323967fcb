-f rtl/codegen/kg_codegen.f
-f rtl/chk/kg_codegen_chk.f
rtl/acq/kg_acq_wipe.sv
rtl/acq/kg_acq_chip_fetch.sv
rtl/acq/kg_acq_replica.sv
rtl/acq/kg_acq_cells.sv
rtl/acq/kg_acq_readout.sv
rtl/acq/kg_acq_array.sv
rtl/chk/kg_acq_array_chk.sv
rtl/chk/kg_acq_fetch_chk.sv
rtl/chk/kg_acq_array_bind.sv
dv/unit/acq_array/tb_acq_array_pkg.sv
dv/unit/acq_array/tb_acq_array.sv
