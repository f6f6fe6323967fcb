[tasks]
small

[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
!sed -e 's/base_held >= 0/base_held > 0/' -e 's/^module kg_code_fetch_stream$/module kg_code_fetch_stream_m41/' kg_code_fetch_stream.sv > kg_code_fetch_stream_m41.sv
!grep -q 'if (base_held > 0) begin' kg_code_fetch_stream_m41.sv
!grep -q '^module kg_code_fetch_stream_m41$' kg_code_fetch_stream_m41.sv
small: read_slang kg_build_small_pkg.sv kg_pkg.sv kg_code_fetch_stream.sv kg_code_fetch_stream_m41.sv kg_code_fetch_m41_formal.sv --top kg_code_fetch_m41_formal
prep -top kg_code_fetch_m41_formal

[files]
kg_build_small_pkg.sv
../rtl/pkg/kg_pkg.sv
../rtl/codegen/kg_code_fetch_stream.sv
kg_code_fetch_m41_formal.sv
