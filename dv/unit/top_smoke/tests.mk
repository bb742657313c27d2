TESTS += top_smoke top_smoke_small

TOP_SMOKE_SMALL := -GNumAccounts=4 -GInstBuckets=16 -GPosSets=16 -GIdxBuckets=16 -GNumRecords=64

$(BUILD)/unit/top_smoke/tb_top_smoke: $(RTL_SRCS) dv/unit/top_smoke/tb_top_smoke.sv
	$(call vl_binary,$(@D),tb_top_smoke,rtl/lpw.f dv/unit/top_smoke/tb_top_smoke.sv,)

$(BUILD)/unit/top_smoke_small/tb_top_smoke: $(RTL_SRCS) dv/unit/top_smoke/tb_top_smoke.sv
	$(call vl_binary,$(@D),tb_top_smoke,rtl/lpw.f dv/unit/top_smoke/tb_top_smoke.sv,$(TOP_SMOKE_SMALL))

test-top_smoke: $(BUILD)/unit/top_smoke/tb_top_smoke
	$(call vl_run,top_smoke,$<,+seed=1)

test-top_smoke_small: $(BUILD)/unit/top_smoke_small/tb_top_smoke
	$(call vl_run,top_smoke_small,$<,+seed=2)
