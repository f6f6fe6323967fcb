BENCHES += fe
fe_FILES := dv/unit/frontend/fe.f
fe_TOP := tb_fe
fe_BUILDS := survey lite
fe_RANDOM_INIT := kg_sample_front

TESTS += fe_fifo_order
fe_fifo_order_BENCH := fe
fe_fifo_order_SEEDS := amber birch

TESTS += fe_reset_domains
fe_reset_domains_BENCH := fe
fe_reset_domains_SEEDS := amber birch

TESTS += fe_realign
fe_realign_BENCH := fe
fe_realign_SEEDS := amber birch

TESTS += fe_rate_offset
fe_rate_offset_BENCH := fe
fe_rate_offset_SEEDS := amber birch

TESTS += fe_dc_blank
fe_dc_blank_BENCH := fe
fe_dc_blank_SEEDS := amber birch

TESTS += fe_agc_settle
fe_agc_settle_BENCH := fe
fe_agc_settle_SEEDS := amber birch

TESTS += fe_agc_blanking
fe_agc_blanking_BENCH := fe
fe_agc_blanking_SEEDS := amber birch

TESTS += fe_decimator
fe_decimator_BENCH := fe
fe_decimator_SEEDS := amber birch

TESTS += fe_blank_runtime
fe_blank_runtime_BENCH := fe
fe_blank_runtime_SEEDS := amber birch

TESTS += fe_reset_tail
fe_reset_tail_BENCH := fe
fe_reset_tail_SEEDS := amber birch

TESTS += fe_notch_modes
fe_notch_modes_BENCH := fe
fe_notch_modes_SEEDS := amber birch

TESTS += fe_notch_engage
fe_notch_engage_BENCH := fe
fe_notch_engage_SEEDS := amber birch

TESTS += fe_notch_settings
fe_notch_settings_BENCH := fe
fe_notch_settings_SEEDS := amber birch

TESTS += fe_notch_blank
fe_notch_blank_BENCH := fe
fe_notch_blank_SEEDS := amber birch

TESTS += fe_notch_bound
fe_notch_bound_BENCH := fe
fe_notch_bound_SEEDS := amber birch

TESTS += fe_notch_clip
fe_notch_clip_BENCH := fe
fe_notch_clip_SEEDS := amber birch

TESTS += fe_notch_random
fe_notch_random_BENCH := fe
fe_notch_random_SEEDS := amber birch

TESTS += fe_notch_reset
fe_notch_reset_BENCH := fe
fe_notch_reset_SEEDS := amber birch

TESTS += fe_notch_bypass
fe_notch_bypass_BENCH := fe
fe_notch_bypass_SEEDS := amber birch
