WALKER_FILES := rtl/lpw_prims.f rtl/lpw_walker.sv dv/unit/walker/tb_lpw_walker.sv
WALKER_SRCS := $(RTL_SRCS) $(WALKER_FILES)

# $(call walker_build,config,parameters)
define walker_build
$(BUILD)/walker/$(1)/tb_lpw_walker: $(WALKER_SRCS)
	$$(call vl_binary,$$(@D),tb_lpw_walker,$(WALKER_FILES),$(2))
endef

# $(call walker_test,name,config,plusargs)
define walker_test
TESTS += $(1)
test-$(1): $(BUILD)/walker/$(2)/tb_lpw_walker
	$$(call vl_run,$(1),$$<,$(3))
endef

$(eval $(call walker_build,small,-GNumRecords=256 -GNumAccounts=8))
$(eval $(call walker_build,full,-GNumRecords=32768 -GNumAccounts=512))

$(eval $(call walker_test,walker_random,small,+mode=random +seed=1 +rounds=20))
$(eval $(call walker_test,walker_join,small,+mode=join +seed=2))
$(eval $(call walker_test,walker_reuse,small,+mode=reuse +seed=3))
$(eval $(call walker_test,walker_repass,small,+mode=repass +seed=4))
$(eval $(call walker_test,walker_reset,small,+mode=reset +seed=8))
$(eval $(call walker_test,walker_kill_timing,small,+mode=killtiming +seed=9))
$(eval $(call walker_test,walker_sweep_interleaved,full,+mode=interleaved +seed=5))
$(eval $(call walker_test,walker_sweep_blocks,full,+mode=blocks +seed=6))
$(eval $(call walker_test,walker_sweep_runs,full,+mode=runs +seed=7))
