[tasks]
width3
width5
width8

[options]
mode prove

[engines]
abc pdr

[script]
width3: read_slang -G WIDTH=3 kg_codegen_rr_pick.sv kg_rr_pick_formal.sv --top kg_rr_pick_formal
width5: read_slang -G WIDTH=5 kg_codegen_rr_pick.sv kg_rr_pick_formal.sv --top kg_rr_pick_formal
width8: read_slang -G WIDTH=8 kg_codegen_rr_pick.sv kg_rr_pick_formal.sv --top kg_rr_pick_formal
prep -top kg_rr_pick_formal

[files]
../rtl/codegen/kg_codegen_rr_pick.sv
kg_rr_pick_formal.sv
