[tasks]
small

[options]
mode prove

[engines]
abc pdr

[script]
small: read_slang kg_build_small_pkg.sv kg_pkg.sv kg_codegen_rr_pick.sv kg_code_fetch_stream.sv kg_code_fetch.sv kg_code_fetch_pick_formal.sv --top kg_code_fetch_pick_formal
prep -top kg_code_fetch_pick_formal
flatten
cutpoint kg_code_fetch_pick_formal/w:u_fetch.needy kg_code_fetch_pick_formal/w:u_fetch.fill_needy kg_code_fetch_pick_formal/w:u_fetch.fill_starved kg_code_fetch_pick_formal/w:u_fetch.sel_free

[files]
kg_build_small_pkg.sv
../rtl/pkg/kg_pkg.sv
../rtl/codegen/kg_codegen_rr_pick.sv
../rtl/codegen/kg_code_fetch_stream.sv
../rtl/codegen/kg_code_fetch.sv
kg_code_fetch_pick_formal.sv
