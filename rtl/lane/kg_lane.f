rtl/lane/kg_lane_carrier_lut.sv
rtl/lane/kg_lane_nco.sv
rtl/lane/kg_lane_late_fix.sv
rtl/lane/kg_lane_replica.sv
rtl/lane/kg_lane_accum.sv
rtl/lane/kg_lane_capture.sv
rtl/lane/kg_lane.sv
rtl/lane/kg_dump_queue.sv
rtl/lane/kg_lane_array.sv
