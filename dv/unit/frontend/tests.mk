TESTS += fe_fifo_order
fe_fifo_order_FILES := dv/unit/frontend/fe_fifo_order.f
fe_fifo_order_TOP := tb_fe_fifo_order
fe_fifo_order_BUILDS := survey lite
fe_fifo_order_SEEDS := amber

TESTS += fe_reset_domains
fe_reset_domains_FILES := dv/unit/frontend/fe_reset_domains.f
fe_reset_domains_TOP := tb_fe_reset_domains
fe_reset_domains_BUILDS := survey lite
fe_reset_domains_SEEDS := amber

TESTS += fe_realign
fe_realign_FILES := dv/unit/frontend/fe_realign.f
fe_realign_TOP := tb_fe_realign
fe_realign_BUILDS := survey lite
fe_realign_SEEDS := amber

TESTS += fe_rate_offset
fe_rate_offset_FILES := dv/unit/frontend/fe_rate_offset.f
fe_rate_offset_TOP := tb_fe_rate_offset
fe_rate_offset_BUILDS := survey lite
fe_rate_offset_SEEDS := amber

TESTS += fe_dc_blank
fe_dc_blank_FILES := dv/unit/frontend/fe_dc_blank.f
fe_dc_blank_TOP := tb_fe_dc_blank
fe_dc_blank_BUILDS := survey lite
fe_dc_blank_SEEDS := amber

TESTS += fe_agc_settle
fe_agc_settle_FILES := dv/unit/frontend/fe_agc_settle.f
fe_agc_settle_TOP := tb_fe_agc_settle
fe_agc_settle_BUILDS := survey lite
fe_agc_settle_SEEDS := amber

TESTS += fe_agc_blanking
fe_agc_blanking_FILES := dv/unit/frontend/fe_agc_blanking.f
fe_agc_blanking_TOP := tb_fe_agc_blanking
fe_agc_blanking_BUILDS := survey lite
fe_agc_blanking_SEEDS := amber

TESTS += fe_decimator
fe_decimator_FILES := dv/unit/frontend/fe_decimator.f
fe_decimator_TOP := tb_fe_decimator
fe_decimator_BUILDS := survey lite
fe_decimator_SEEDS := amber
