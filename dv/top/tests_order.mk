TOP_TESTS += \
  top_tb_session_held:small:+test=session_held \
  top_tb_v2_lane_held:small:+test=v2_lane_held \
  top_tb_v5_cuts_stalled:small:+test=v5_cuts_stalled \
  top_tb_account_new_ahead:small:+test=account_new_ahead \
  top_tb_account_closed_behind:small:+test=account_closed_behind \
  top_tb_account_disabled_behind:small:+test=account_disabled_behind \
  top_tb_framing_behind_cancel:small:+test=framing_behind_cancel \
  top_tb_account_race:small:+test=account_race,+seed=5

# Throughput on further seeds, each a full run of 100,000 messages
ORDER_SOAK := $(addprefix top_soak_throughput_s,2 3 4 5 6 7 8 9)

.PHONY: soak-order
soak: soak-order
soak-order: $(addprefix soak-,$(ORDER_SOAK))
soak-top_soak_throughput_s%: $(TOP_TB_DIR)/small/lpw_tb_top
	$(call vl_run,top_soak_throughput_s$*,$(TOP_TB_DIR)/small/lpw_tb_top,+test=throughput +seed=$*)
