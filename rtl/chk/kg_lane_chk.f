rtl/chk/kg_lane_chk.sv
rtl/chk/kg_lane_nco_chk.sv
rtl/chk/kg_lane_store_chk.sv
rtl/chk/kg_lane_queue_chk.sv
rtl/chk/kg_lane_bind.sv
