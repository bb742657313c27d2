TOP_TESTS += \
  top_tb_rate_reasons:small:+test=rate_reasons \
  top_tb_rate_burst:small:+test=rate_burst \
  top_tb_rate_time_jump:small:+test=rate_time_jump \
  top_tb_rate_forward:small:+test=rate_forward \
  top_tb_rate_time_wrap:small:+test=rate_time_wrap \
  top_tb_feed_host_write:small:+test=feed_host_write \
  top_tb_rate_reject_free:small:+test=rate_reject_free \
  top_tb_rate_commit:small:+test=rate_commit \
  top_tb_rate_replace_cancel:small:+test=rate_replace_cancel \
  top_tb_feed_race:small:+test=feed_race \
  top_tb_feed_move:small:+test=feed_move \
  top_tb_feed_unknown:small:+test=feed_unknown \
  top_tb_feed_full_rate:small:+test=feed_full_rate \
  top_tb_cancel_disabled:small:+test=cancel_disabled \
  top_tb_readback_bound:small:+test=readback_bound \
  top_tb_readback_values:small:+test=readback_values

# Long runs with the second ring active
.PHONY: soak-ring
soak: soak-ring
soak-ring: $(TOP_TB_DIR)/small/lpw_tb_top
	$(call vl_run,top_soak_ring_s21,$(TOP_TB_DIR)/small/lpw_tb_top,+test=random +messages=40000 +seed=21)
	$(call vl_run,top_soak_ring_s22,$(TOP_TB_DIR)/small/lpw_tb_top,+test=random +messages=40000 +seed=22)
