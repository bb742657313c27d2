# Kill walker and mass cancel. The full table sweeps run on the small build here and on the
# full-size build in make soak.
TOP_TESTS += \
  top_tb_walker_sweep_interleaved:small:+test=walker_sweep_interleaved \
  top_tb_walker_sweep_blocks:small:+test=walker_sweep_blocks \
  top_tb_walker_sweep_runs:small:+test=walker_sweep_runs \
  top_tb_walker_sweep_session:small:+test=walker_sweep_session \
  top_tb_walker_sweep_account:small:+test=walker_sweep_account \
  top_tb_walker_join:small:+test=walker_join,+seed=21 \
  top_tb_walker_join_slots:small:+test=walker_join_slots \
  top_tb_walker_second_pass:small:+test=walker_second_pass,+seed=22 \
  top_tb_walker_cancel_reject:small:+test=walker_cancel_reject \
  top_tb_walker_reports:small:+test=walker_reports,+seed=23 \
  top_tb_walker_pins:small:+test=walker_pins,+seed=24 \
  top_tb_walker_race:small:+test=walker_race \
  top_tb_walker_stalled_lane:small:+test=walker_stalled_lane \
  top_tb_walker_reset:small:+test=walker_reset \
  top_tb_walker_join_s33:small:+test=walker_join,+seed=33 \
  top_tb_walker_pins_s33:small:+test=walker_pins,+seed=33 \
  top_tb_walker_strategy_random:small:+test=walker_strategy_random,+seed=25 \
  top_tb_walker_strategy_random_s26:small:+test=walker_strategy_random,+seed=26 \
  top_tb_walker_close_doubt:small:+test=walker_close_doubt

WALKER_FULL := $(TOP_TB_DIR)/full/lpw_tb_top

.PHONY: soak-walker
soak-walker: $(WALKER_FULL)
	$(call vl_run,top_soak_walker_interleaved,$(WALKER_FULL),+test=walker_sweep_interleaved)
	$(call vl_run,top_soak_walker_blocks,$(WALKER_FULL),+test=walker_sweep_blocks)
	$(call vl_run,top_soak_walker_runs,$(WALKER_FULL),+test=walker_sweep_runs)
	$(call vl_run,top_soak_walker_session,$(WALKER_FULL),+test=walker_sweep_session)
	$(call vl_run,top_soak_walker_account,$(WALKER_FULL),+test=walker_sweep_account)
	@cat $(RESULTS)/top_soak_walker_*.result
	@grep -h '^walker sweep:' $(BUILD)/logs/top_soak_walker_*.log

soak: soak-walker
