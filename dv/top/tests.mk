TOP_TB_DIR := $(BUILD)/top_tb
TOP_TB_DEPS := $(RTL_SRCS) $(wildcard dv/top/*.sv dv/top/*.svh dv/model/*.cpp dv/model/*.h)
TOP_TB_SRCS := rtl/lpw.f dv/top/lpw_tb_pkg.sv dv/top/lpw_tb_top.sv
TOP_TB_FLAGS := +incdir+dv/top -Wno-MULTIDRIVEN -Wno-WIDTH -Wno-UNUSED

# The model's C++ is compiled in the testbench build, so its files share the job pool with the generated ones.
TOP_TB_SRCS += $(abspath $(wildcard dv/model/*.cpp))

TOP_SMALL := -GNumAccounts=4 -GInstBuckets=4 -GPosSets=8 -GIdxBuckets=128 -GNumRecords=1024

# Every top-level test waits for this build, so made alone it takes all the cores.
$(TOP_TB_DIR)/small/lpw_tb_top: VL_JOBS = $(shell nproc)

$(TOP_TB_DIR)/small/lpw_tb_top: $(TOP_TB_DEPS)
	$(call vl_binary,$(TOP_TB_DIR)/small,lpw_tb_top,$(TOP_TB_SRCS),$(TOP_TB_FLAGS) $(TOP_SMALL))

$(TOP_TB_DIR)/full/lpw_tb_top: $(TOP_TB_DEPS)
	$(call vl_binary,$(TOP_TB_DIR)/full,lpw_tb_top,$(TOP_TB_SRCS),$(TOP_TB_FLAGS))

# name:build:plusargs
TOP_TESTS := \
  top_tb_smoke:small:+test=smoke \
  top_tb_random_s1:small:+test=random,+seed=1 \
  top_tb_random_s2:small:+test=random,+seed=2 \
  top_tb_random_clean:small:+test=random_clean \
  top_tb_throughput:small:+test=throughput \
  top_tb_throughput_live_pick:small:+test=throughput_live_pick \
  top_tb_reset:small:+test=reset \
  top_tb_reasons:small:+test=reasons \
  top_tb_notional:small:+test=notional \
  top_tb_late_framing:small:+test=late_framing \
  top_tb_audit_stall:small:+test=audit_stall \
  top_tb_reject_stall:small:+test=reject_stall \
  top_tb_fill_between:small:+test=fill_between \
  top_tb_replace_race:small:+test=replace_race \
  top_tb_new_cancel:small:+test=new_cancel \
  top_tb_commit:small:+test=commit \
  top_tb_account_move:small:+test=account_move \
  top_tb_report_hold:small:+test=report_hold \
  top_tb_tables:small:+test=tables \
  top_tb_kill:small:+test=kill \
  top_tb_feed_port:small:+test=feed_port \
  top_tb_dup_next_slot:small:+test=dup_next_slot \
  top_tb_reuse_after_free:small:+test=reuse_after_free \
  top_tb_fill_races_cancel:small:+test=fill_races_cancel \
  top_tb_two_misses_one_set:small:+test=two_misses_one_set \
  top_tb_hold_bound:small:+test=hold_bound \
  top_tb_reject_new_replace_pending:small:+test=reject_new_replace_pending \
  top_tb_settle_close:small:+test=settle_close \
  top_tb_frees_back_to_back:small:+test=frees_back_to_back \
  top_tb_cancel_account:small:+test=cancel_account \
  top_tb_record_read:small:+test=record_read \
  top_tb_session_fills:small:+test=session_fills \
  top_tb_audit_full_stop:small:+test=audit_full_stop \
  top_tb_replace_side_byte:small:+test=replace_side_byte \
  top_tb_replace_side_bit:small:+test=replace_side_bit

# Further test lists of the top-level testbench, one file an area
include $(wildcard dv/top/tests_*.mk)

define top_test_rule
TESTS += $(word 1,$(subst :, ,$(1)))
test-$(word 1,$(subst :, ,$(1))): $(TOP_TB_DIR)/$(word 2,$(subst :, ,$(1)))/lpw_tb_top
	$$(call vl_run,$(word 1,$(subst :, ,$(1))),$(TOP_TB_DIR)/$(word 2,$(subst :, ,$(1)))/lpw_tb_top,$(subst $(comma), ,$(word 3,$(subst :, ,$(1)))))
endef

comma := ,
$(foreach t,$(TOP_TESTS),$(eval $(call top_test_rule,$(t))))

# The top-level build and its tests run apart, the throughput test first.
TEST_FIRST += $(TOP_TB_DIR)/small/lpw_tb_top test-top_tb_throughput \
  $(foreach t,$(TOP_TESTS),test-$(word 1,$(subst :, ,$(t))))

.PHONY: soak
soak: $(TOP_TB_DIR)/small/lpw_tb_top $(TOP_TB_DIR)/full/lpw_tb_top
	$(call vl_run,top_soak_smoke_full,$(TOP_TB_DIR)/full/lpw_tb_top,+test=smoke)
	$(call vl_run,top_soak_random,$(TOP_TB_DIR)/small/lpw_tb_top,+test=random +messages=60000 +seed=11)
	$(call vl_run,top_soak_full,$(TOP_TB_DIR)/full/lpw_tb_top,+test=random +messages=40000 +seed=12)
	@cat $(RESULTS)/top_soak_*.result
