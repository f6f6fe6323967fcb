[tasks]
depth3
data3

[options]
depth3: mode prove
data3: mode bmc
data3: depth 15

[engines]
depth3: abc pdr
data3: abc bmc3

[script]
depth3: read_slang -G DEPTH=3 -G CHECK_DATA=0 kg_build_pkg.sv kg_pkg.sv kg_csr_pkg.sv kg_stream_if.sv kg_sync_fifo.sv kg_mgr_jobs.sv kg_mgr_jobs_formal.sv --top kg_mgr_jobs_formal
data3: read_slang -G DEPTH=3 -G CHECK_DATA=1 kg_build_pkg.sv kg_pkg.sv kg_csr_pkg.sv kg_stream_if.sv kg_sync_fifo.sv kg_mgr_jobs.sv kg_mgr_jobs_formal.sv --top kg_mgr_jobs_formal
prep -top kg_mgr_jobs_formal

[files]
../rtl/build/lite/kg_build_pkg.sv
../rtl/pkg/kg_pkg.sv
../rtl/pkg/kg_csr_pkg.sv
../rtl/if/kg_stream_if.sv
../rtl/common/kg_sync_fifo.sv
../rtl/mgr/kg_mgr_jobs.sv
kg_mgr_jobs_formal.sv
