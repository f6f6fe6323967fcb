[tasks]
hold5
hold40

[options]
mode prove

[engines]
abc pdr

[script]
hold5: read_slang -G HOLD_MAX=5 kg_build_small_pkg.sv kg_pkg.sv kg_csr_pkg.sv kg_fe_notch_pkg.sv kg_fe_notch_engage.sv kg_fe_notch_engage_formal.sv --top kg_fe_notch_engage_formal
hold40: read_slang -G HOLD_MAX=40 kg_build_small_pkg.sv kg_pkg.sv kg_csr_pkg.sv kg_fe_notch_pkg.sv kg_fe_notch_engage.sv kg_fe_notch_engage_formal.sv --top kg_fe_notch_engage_formal
prep -top kg_fe_notch_engage_formal

[files]
kg_build_small_pkg.sv
../rtl/pkg/kg_pkg.sv
../rtl/pkg/kg_csr_pkg.sv
../rtl/frontend/kg_fe_notch_pkg.sv
../rtl/frontend/kg_fe_notch_engage.sv
kg_fe_notch_engage_formal.sv
