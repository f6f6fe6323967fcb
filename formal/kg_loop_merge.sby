[tasks]
lite

[options]
mode prove

[engines]
abc pdr

[script]
lite: read_slang kg_build_pkg.sv kg_pkg.sv kg_stream_if.sv kg_loop_merge.sv kg_loop_merge_formal.sv --top kg_loop_merge_formal
prep -top kg_loop_merge_formal

[files]
../rtl/build/lite/kg_build_pkg.sv
../rtl/pkg/kg_pkg.sv
../rtl/if/kg_stream_if.sv
../rtl/loop/kg_loop_merge.sv
kg_loop_merge_formal.sv
