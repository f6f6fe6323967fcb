[tasks]
bound
half_plane

[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
bound: read_slang -G HALF_PLANE=0 kg_build_small_pkg.sv kg_pkg.sv kg_csr_pkg.sv kg_fe_notch_pkg.sv kg_fe_notch_section.sv kg_fe_notch_section_formal.sv --top kg_fe_notch_section_formal
half_plane: read_slang -G HALF_PLANE=1 kg_build_small_pkg.sv kg_pkg.sv kg_csr_pkg.sv kg_fe_notch_pkg.sv kg_fe_notch_section.sv kg_fe_notch_section_formal.sv --top kg_fe_notch_section_formal
prep -top kg_fe_notch_section_formal

[files]
kg_build_small_pkg.sv
../rtl/pkg/kg_pkg.sv
../rtl/pkg/kg_csr_pkg.sv
../rtl/frontend/kg_fe_notch_pkg.sv
../rtl/frontend/kg_fe_notch_section.sv
kg_fe_notch_section_formal.sv
