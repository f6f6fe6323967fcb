[tasks]
small
gap_survey
gap_lite

[options]
mode prove

[engines]
abc pdr

[script]
small: read_slang kg_build_small_pkg.sv kg_pkg.sv kg_codegen_rr_pick.sv kg_code_fetch_stream.sv kg_code_fetch.sv kg_code_fetch_pick_formal.sv --top kg_code_fetch_pick_formal
gap_survey: read_slang -G CHECK_WAIT=0 -G CHECK_GAP=1 -G GRANT_WAIT=7 -G PICK_GAP=7 kg_build_small_pkg.sv kg_pkg.sv kg_codegen_rr_pick.sv kg_code_fetch_stream.sv kg_code_fetch.sv kg_code_fetch_pick_formal.sv --top kg_code_fetch_pick_formal
gap_lite: read_slang -G CHECK_WAIT=0 -G CHECK_GAP=1 -G GRANT_WAIT=3 -G PICK_GAP=3 kg_build_small_pkg.sv kg_pkg.sv kg_codegen_rr_pick.sv kg_code_fetch_stream.sv kg_code_fetch.sv kg_code_fetch_pick_formal.sv --top kg_code_fetch_pick_formal
prep -top kg_code_fetch_pick_formal
flatten
small: cutpoint kg_code_fetch_pick_formal/w:u_fetch.needy kg_code_fetch_pick_formal/w:u_fetch.fill_needy kg_code_fetch_pick_formal/w:u_fetch.fill_starved kg_code_fetch_pick_formal/w:u_fetch.sel_free
gap_survey: cutpoint kg_code_fetch_pick_formal/w:u_fetch.needy kg_code_fetch_pick_formal/w:u_fetch.fill_needy kg_code_fetch_pick_formal/w:u_fetch.fill_starved
gap_lite: cutpoint kg_code_fetch_pick_formal/w:u_fetch.needy kg_code_fetch_pick_formal/w:u_fetch.fill_needy kg_code_fetch_pick_formal/w:u_fetch.fill_starved

[files]
kg_build_small_pkg.sv
../rtl/pkg/kg_pkg.sv
../rtl/codegen/kg_codegen_rr_pick.sv
../rtl/codegen/kg_code_fetch_stream.sv
../rtl/codegen/kg_code_fetch.sv
kg_code_fetch_pick_formal.sv
