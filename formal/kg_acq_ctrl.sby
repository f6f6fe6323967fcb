[tasks]
lite

[options]
mode prove

[engines]
abc pdr

[script]
lite: read_slang -G SNAPSHOT_SAMPLES=9 kg_build_pkg.sv kg_pkg.sv kg_csr_pkg.sv kg_acq_pkg.sv kg_stream_if.sv kg_decim_if.sv kg_acq_snap_if.sv kg_ram_flops.sv kg_ram_1p.sv kg_acq_snapshot.sv kg_acq_ctrl.sv kg_acq_ctrl_formal.sv --top kg_acq_ctrl_formal
prep -top kg_acq_ctrl_formal

[files]
../rtl/build/lite/kg_build_pkg.sv
../rtl/pkg/kg_pkg.sv
../rtl/pkg/kg_csr_pkg.sv
../rtl/pkg/kg_acq_pkg.sv
../rtl/if/kg_stream_if.sv
../rtl/if/kg_decim_if.sv
../rtl/if/kg_acq_snap_if.sv
../rtl/common/kg_ram_flops.sv
../rtl/common/kg_ram_1p.sv
../rtl/acq/kg_acq_snapshot.sv
../rtl/acq/kg_acq_ctrl.sv
kg_acq_ctrl_formal.sv
