TESTS += lane_taps
lane_taps_FILES := dv/unit/lane/lane_taps.f
lane_taps_TOP := tb_lane_taps
lane_taps_BUILDS := survey lite
lane_taps_SEEDS := amber

TESTS += lane_nco_sum
lane_nco_sum_FILES := dv/unit/lane/lane_nco_sum.f
lane_nco_sum_TOP := tb_lane_nco_sum
lane_nco_sum_BUILDS := survey lite
lane_nco_sum_SEEDS := amber

TESTS += lane_full_scale
lane_full_scale_FILES := dv/unit/lane/lane_full_scale.f
lane_full_scale_TOP := tb_lane_full_scale
lane_full_scale_BUILDS := survey lite
lane_full_scale_SEEDS := amber
lane_full_scale_LONG := 1

TESTS += lane_dump_order
lane_dump_order_FILES := dv/unit/lane/lane_dump_order.f
lane_dump_order_TOP := tb_lane_dump_order
lane_dump_order_BUILDS := survey lite
lane_dump_order_SEEDS := amber

TESTS += lane_updates
lane_updates_FILES := dv/unit/lane/lane_updates.f
lane_updates_TOP := tb_lane_updates
lane_updates_BUILDS := survey lite
lane_updates_SEEDS := amber

TESTS += lane_capture_epoch
lane_capture_epoch_FILES := dv/unit/lane/lane_capture_epoch.f
lane_capture_epoch_TOP := tb_lane_capture_epoch
lane_capture_epoch_BUILDS := survey lite
lane_capture_epoch_SEEDS := amber

