CORE_FILES := rtl/lpw_pkg.sv rtl/lpw_exposure_pkg.sv rtl/lpw_prims.f rtl/lpw_notional.sv rtl/lpw_lot_check.sv \
  rtl/lpw_collar.sv rtl/lpw_lookup.sv rtl/lpw_refprice.sv rtl/lpw_limits.sv rtl/lpw_order_check.sv \
  rtl/lpw_exposure_rams.sv rtl/lpw_exposure_read.sv rtl/lpw_exposure_serializer.sv \
  rtl/lpw_exposure_readback.sv rtl/lpw_exposure_store.sv rtl/lpw_rate_limiter.sv rtl/lpw_verdict.sv rtl/lpw_core.sv \
  dv/formal/exposure/lpw_exposure_check.sv dv/unit/core/lpw_exposure_bind.sv dv/unit/core/tb_lpw_core.sv
CORE_SRCS := $(RTL_SRCS) $(filter-out %.f,$(CORE_FILES))

# $(call core_build,config,parameters)
define core_build
$(BUILD)/core/$(1)/tb_lpw_core: $(CORE_SRCS)
	$$(call vl_binary,$$(@D),tb_lpw_core,$(CORE_FILES),$(2))
endef

# $(call core_test,name,config,plusargs)
define core_test
TESTS += $(1)
test-$(1): $(BUILD)/core/$(2)/tb_lpw_core
	$$(call vl_run,$(1),$$<,$(3))
endef

$(eval $(call core_build,small,-GNumAccounts=4 -GInstBuckets=2 -GPosSets=4))
$(eval $(call core_build,one_set,-GNumAccounts=4 -GInstBuckets=2 -GPosSets=1))

# The notional, lot and collar units alone, against wide arithmetic in the testbench
UNITS_FILES := rtl/lpw_pkg.sv rtl/lpw_notional.sv rtl/lpw_lot_check.sv rtl/lpw_collar.sv \
  dv/unit/core/tb_lpw_check_units.sv

$(BUILD)/core/check_units/tb_lpw_check_units: $(RTL_SRCS) dv/unit/core/tb_lpw_check_units.sv
	$(call vl_binary,$(@D),tb_lpw_check_units,+incdir+rtl $(UNITS_FILES),)

TESTS += core_check_units
test-core_check_units: $(BUILD)/core/check_units/tb_lpw_check_units
	$(call vl_run,core_check_units,$<,+seed=1 +cycles=100000)

$(eval $(call core_test,core_random,small,+seed=1 +slots=6000 +scenario=random))
$(eval $(call core_test,core_one_position,small,+seed=2 +slots=4000 +scenario=one_position))
$(eval $(call core_test,core_set_full,one_set,+seed=3 +slots=4000 +scenario=sets))
$(eval $(call core_test,core_modes,small,+seed=4 +slots=4000 +scenario=modes))
$(eval $(call core_test,core_extreme,small,+seed=5 +slots=2000 +scenario=extreme))
$(eval $(call core_test,core_commit,small,+seed=6 +slots=2000 +scenario=commit))
$(eval $(call core_test,core_commit_twice,small,+seed=10 +slots=2000 +scenario=commit_twice))
$(eval $(call core_test,core_move,small,+seed=7 +slots=3000 +scenario=move))
$(eval $(call core_test,core_ahead,small,+seed=8 +slots=2000 +scenario=ahead))
$(eval $(call core_test,core_rate,small,+seed=9 +slots=5000 +scenario=rate))
