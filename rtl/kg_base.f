rtl/pkg/kg_pkg.sv
rtl/pkg/kg_csr_pkg.sv
rtl/pkg/kg_acq_pkg.sv
rtl/if/kg_slot_if.sv
rtl/if/kg_notch_if.sv
rtl/if/kg_decim_if.sv
rtl/if/kg_raw_if.sv
rtl/if/kg_code_rd_if.sv
rtl/if/kg_stream_if.sv
rtl/if/kg_update_if.sv
rtl/if/kg_dump_rd_if.sv
rtl/if/kg_capture_if.sv
rtl/if/kg_late_fix_if.sv
rtl/if/kg_csr_if.sv
rtl/if/kg_sec_rd_if.sv
rtl/if/kg_acq_snap_if.sv
rtl/if/kg_acq_psum_if.sv
rtl/if/kg_mgr_cmd_if.sv
rtl/common/kg_sync_2ff.sv
rtl/common/kg_sync_fifo.sv
rtl/common/kg_ram_flops.sv
rtl/common/kg_ram_1p.sv
rtl/common/kg_ram_1r1w.sv
