rtl/sync/kg_sec_sync_stream.sv
rtl/sync/kg_sec_sync_score.sv
rtl/sync/kg_sec_sync.sv
