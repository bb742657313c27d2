RATE_FILES := rtl/lpw_pkg.sv rtl/lpw_rate_limiter.sv dv/unit/rate/tb_lpw_rate_limiter.sv

$(BUILD)/unit/rate/tb_lpw_rate_limiter: $(RTL_SRCS) dv/unit/rate/tb_lpw_rate_limiter.sv
	$(call vl_binary,$(@D),tb_lpw_rate_limiter,+incdir+rtl $(RATE_FILES),)

# name:plusargs
RATE_TESTS := \
  rate_random:+scenario=random,+seed=1,+slots=20000 \
  rate_extreme:+scenario=extreme,+seed=2,+slots=20000

define rate_test_rule
TESTS += $(word 1,$(subst :, ,$(1)))
test-$(word 1,$(subst :, ,$(1))): $(BUILD)/unit/rate/tb_lpw_rate_limiter
	$$(call vl_run,$(word 1,$(subst :, ,$(1))),$$<,$(subst $(comma), ,$(word 2,$(subst :, ,$(1)))))
endef

$(foreach t,$(RATE_TESTS),$(eval $(call rate_test_rule,$(t))))
