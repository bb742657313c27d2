PRIM_SRCS := $(RTL_SRCS) rtl/lpw_prims.f

# $(call prim_test,name,testbench,seed,flags)
define prim_test
TESTS += prim_$(1)

$(BUILD)/prims/$(1)/$(2): $(PRIM_SRCS) dv/prims/$(2).sv $(if $(findstring MACROS,$(4)),$(MACRO_MODELS))
	$$(call vl_binary,$$(@D),$(2),rtl/lpw_prims.f $(if $(findstring MACROS,$(4)),$(MACRO_MODELS)) dv/prims/$(2).sv,$(4))

test-prim_$(1): $(BUILD)/prims/$(1)/$(2)
	$$(call vl_run,prim_$(1),$$<,+seed=$(3))
endef

$(eval $(call prim_test,ram_1p,tb_lpw_ram_1p,1,-DLPW_ASAP7_MACROS -GDepth=4096 -GWidth=64))
$(eval $(call prim_test,ram_1p_odd,tb_lpw_ram_1p,2,-GDepth=37 -GWidth=9))
$(eval $(call prim_test,ram_1p_macro,tb_lpw_ram_1p,3,-DLPW_ASAP7_MACROS -GDepth=300 -GWidth=70))
$(eval $(call prim_test,ram_1p_macro_shallow,tb_lpw_ram_1p,4,-DLPW_ASAP7_MACROS -GDepth=40 -GWidth=200))
$(eval $(call prim_test,ram_1p_pipe,tb_lpw_ram_1p,5,-GDepth=37 -GWidth=9 -GPipelined=1))
$(eval $(call prim_test,ram_1p_pipe_groups,tb_lpw_ram_1p,6,-GDepth=37 -GWidth=9 -GPipelined=1 -GMacroGroups=4))
$(eval $(call prim_test,ram_1p_macro_pipe,tb_lpw_ram_1p,7,-DLPW_ASAP7_MACROS -GDepth=300 -GWidth=70 -GPipelined=1))
$(eval $(call prim_test,ram_1p_macro_pipe_groups,tb_lpw_ram_1p,8,-DLPW_ASAP7_MACROS -GDepth=300 -GWidth=70 -GPipelined=1 -GMacroGroups=3))
$(eval $(call prim_test,ram_1p_pipe_shallow,tb_lpw_ram_1p,9,-GDepth=5 -GWidth=3 -GPipelined=1 -GMacroGroups=8))
$(eval $(call prim_test,ram_1p_macro_pipe_shallow,tb_lpw_ram_1p,10,-DLPW_ASAP7_MACROS -GDepth=40 -GWidth=200 -GPipelined=1))
$(eval $(call prim_test,ram_1r1w,tb_lpw_ram_1r1w,1,))
$(eval $(call prim_test,ram_1r1w_odd,tb_lpw_ram_1r1w,2,-GDepth=5 -GWidth=3))
$(eval $(call prim_test,ram_1r1w_macro,tb_lpw_ram_1r1w,3,-DLPW_ASAP7_MACROS -GDepth=300 -GWidth=70))
$(eval $(call prim_test,ram_1r1w_stage,tb_lpw_ram_1r1w,4,-GDepth=37 -GWidth=9 -GReadStage=1))
$(eval $(call prim_test,ram_1r1w_macro_stage,tb_lpw_ram_1r1w,5,-DLPW_ASAP7_MACROS -GDepth=300 -GWidth=70 -GReadStage=1))
$(eval $(call prim_test,ram_1r1w_macro_groups,tb_lpw_ram_1r1w,6,-DLPW_ASAP7_MACROS -GDepth=1024 -GWidth=70 -GReadStage=1 -GReadGroups=4))
$(eval $(call prim_test,ram_1r1w_pipe,tb_lpw_ram_1r1w,7,-GDepth=37 -GWidth=9 -GPipelined=1))
$(eval $(call prim_test,ram_1r1w_pipe_groups,tb_lpw_ram_1r1w,8,-GDepth=37 -GWidth=9 -GPipelined=1 -GMacroGroups=4))
$(eval $(call prim_test,ram_1r1w_pipe_shallow,tb_lpw_ram_1r1w,9,-GDepth=5 -GWidth=3 -GPipelined=1 -GMacroGroups=8))
$(eval $(call prim_test,ram_1r1w_macro_pipe,tb_lpw_ram_1r1w,10,-DLPW_ASAP7_MACROS -GDepth=300 -GWidth=70 -GPipelined=1))
$(eval $(call prim_test,ram_1r1w_macro_pipe_groups,tb_lpw_ram_1r1w,11,-DLPW_ASAP7_MACROS -GDepth=1024 -GWidth=70 -GPipelined=1 -GMacroGroups=3))
$(eval $(call prim_test,ram_1r1w_macro_pipe_row_groups,tb_lpw_ram_1r1w,12,-DLPW_ASAP7_MACROS -GDepth=300 -GWidth=70 -GPipelined=1 -GMacroGroups=3))
$(eval $(call prim_test,fifo_depth1,tb_lpw_fifo,2,-GDepth=1 -GWidth=8))
$(eval $(call prim_test,fifo_odd,tb_lpw_fifo,3,-GDepth=5 -GWidth=7))
$(eval $(call prim_test,fifo_ram,tb_lpw_fifo,4,-GDepth=300 -GWidth=32))
$(eval $(call prim_test,fifo_ram_macro,tb_lpw_fifo,5,-DLPW_ASAP7_MACROS -GDepth=300 -GWidth=32))
$(eval $(call prim_test,fifo_gated,tb_lpw_fifo,6,-GGated=1 -GDepth=8 -GWidth=65))
$(eval $(call prim_test,fifo_gated_odd,tb_lpw_fifo,7,-GGated=1 -GDepth=5 -GWidth=7))
$(eval $(call prim_test,fifo_gated_clock,tb_lpw_fifo,8,-DLPW_ASAP7_MACROS -GGated=1 -GDepth=8 -GWidth=65))
$(eval $(call prim_test,fifo_gated_clock_depth1,tb_lpw_fifo,9,-DLPW_ASAP7_MACROS -GGated=1 -GDepth=1 -GWidth=8))
$(eval $(call prim_test,fifo_head,tb_lpw_fifo,10,-GHeadReg=1))
$(eval $(call prim_test,fifo_head_depth2,tb_lpw_fifo,11,-GHeadReg=1 -GDepth=2 -GWidth=8))
$(eval $(call prim_test,fifo_head_odd,tb_lpw_fifo,12,-GHeadReg=1 -GDepth=5 -GWidth=7))
$(eval $(call prim_test,fifo_head_ram,tb_lpw_fifo,13,-GHeadReg=1 -GDepth=300 -GWidth=32))
$(eval $(call prim_test,fifo_head_ram_macro,tb_lpw_fifo,14,-DLPW_ASAP7_MACROS -GHeadReg=1 -GDepth=300 -GWidth=32))
$(eval $(call prim_test,clock_gate,tb_lpw_clock_gate,1,))
$(eval $(call prim_test,sync,tb_lpw_sync,1,))
$(eval $(call prim_test,sync_3,tb_lpw_sync,2,-GWidth=1 -GStages=3 -GResetValue=1))
$(eval $(call prim_test,reset_sync,tb_lpw_reset_sync,1,))

# The plain FIFO test runs a flop-array build and a RAM-backed build, and
# passes only when both pass.
TESTS += prim_fifo

$(BUILD)/prims/fifo/tb_lpw_fifo: $(PRIM_SRCS) dv/prims/tb_lpw_fifo.sv
	$(call vl_binary,$(@D),tb_lpw_fifo,rtl/lpw_prims.f dv/prims/tb_lpw_fifo.sv,)

$(BUILD)/prims/fifo_deep/tb_lpw_fifo: $(PRIM_SRCS) dv/prims/tb_lpw_fifo.sv
	$(call vl_binary,$(@D),tb_lpw_fifo,rtl/lpw_prims.f dv/prims/tb_lpw_fifo.sv,-GDepth=300 -GWidth=32)

test-prim_fifo: $(BUILD)/prims/fifo/tb_lpw_fifo $(BUILD)/prims/fifo_deep/tb_lpw_fifo
	$(call vl_run,prim_fifo_deep,$(BUILD)/prims/fifo_deep/tb_lpw_fifo,+seed=1)
	$(call vl_run,prim_fifo,$<,+seed=1)
	@grep -q '^PASS' $(RESULTS)/prim_fifo_deep.result || cp $(RESULTS)/prim_fifo_deep.result $(RESULTS)/prim_fifo.result
