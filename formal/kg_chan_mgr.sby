[tasks]
owner
wait
release

[options]
mode prove

[engines]
abc pdr

[script]
owner: read_slang -G CHECK_RELEASE=0 -G CHECK_WAIT=0 kg_build_pkg.sv kg_pkg.sv kg_csr_pkg.sv kg_slot_if.sv kg_notch_if.sv kg_stream_if.sv kg_update_if.sv kg_mgr_cmd_if.sv kg_ram_flops.sv kg_ram_1r1w.sv kg_sync_fifo.sv kg_mgr_first_set.sv kg_mgr_handoff.sv kg_mgr_events.sv kg_mgr_jobs.sv kg_mgr_result.sv kg_mgr_reacq_job.sv kg_mgr_cmd.sv kg_chan_mgr.sv kg_chan_mgr_formal.sv --top kg_chan_mgr_formal
wait: read_slang -G CHECK_RELEASE=0 kg_build_small_pkg.sv kg_pkg.sv kg_csr_pkg.sv kg_slot_if.sv kg_notch_if.sv kg_stream_if.sv kg_update_if.sv kg_mgr_cmd_if.sv kg_ram_flops.sv kg_ram_1r1w.sv kg_sync_fifo.sv kg_mgr_first_set.sv kg_mgr_handoff.sv kg_mgr_events.sv kg_mgr_jobs.sv kg_mgr_result.sv kg_mgr_reacq_job.sv kg_mgr_cmd.sv kg_chan_mgr.sv kg_chan_mgr_formal.sv --top kg_chan_mgr_formal
release: read_slang -G CHECK_WAIT=0 kg_build_pkg.sv kg_pkg.sv kg_csr_pkg.sv kg_slot_if.sv kg_notch_if.sv kg_stream_if.sv kg_update_if.sv kg_mgr_cmd_if.sv kg_ram_flops.sv kg_ram_1r1w.sv kg_sync_fifo.sv kg_mgr_first_set.sv kg_mgr_handoff.sv kg_mgr_events.sv kg_mgr_jobs.sv kg_mgr_result.sv kg_mgr_reacq_job.sv kg_mgr_cmd.sv kg_chan_mgr.sv kg_chan_mgr_formal.sv --top kg_chan_mgr_formal
prep -top kg_chan_mgr_formal

[files]
../rtl/build/lite/kg_build_pkg.sv
kg_build_small_pkg.sv
../rtl/pkg/kg_pkg.sv
../rtl/pkg/kg_csr_pkg.sv
../rtl/if/kg_slot_if.sv
../rtl/if/kg_notch_if.sv
../rtl/if/kg_stream_if.sv
../rtl/if/kg_update_if.sv
../rtl/if/kg_mgr_cmd_if.sv
../rtl/common/kg_ram_flops.sv
../rtl/common/kg_ram_1r1w.sv
../rtl/common/kg_sync_fifo.sv
../rtl/mgr/kg_mgr_first_set.sv
../rtl/mgr/kg_mgr_handoff.sv
../rtl/mgr/kg_mgr_events.sv
../rtl/mgr/kg_mgr_jobs.sv
../rtl/mgr/kg_mgr_result.sv
../rtl/mgr/kg_mgr_reacq_job.sv
../rtl/mgr/kg_mgr_cmd.sv
../rtl/mgr/kg_chan_mgr.sv
kg_chan_mgr_formal.sv
