[tasks]
depth8

[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
depth8: read_slang -G DEPTH=8 kg_build_pkg.sv kg_pkg.sv kg_csr_pkg.sv kg_stream_if.sv kg_sync_fifo.sv kg_mgr_jobs.sv kg_mgr_jobs_formal.sv --top kg_mgr_jobs_formal
prep -top kg_mgr_jobs_formal

[files]
../rtl/build/lite/kg_build_pkg.sv
../rtl/pkg/kg_pkg.sv
../rtl/pkg/kg_csr_pkg.sv
../rtl/if/kg_stream_if.sv
../rtl/common/kg_sync_fifo.sv
../rtl/mgr/kg_mgr_jobs.sv
kg_mgr_jobs_formal.sv
