MSGPATH_RTL := rtl/lpw_prims.f rtl/lpw_pkg.sv rtl/lpw_hdr_arbiter.sv rtl/lpw_ingress_port.sv \
  rtl/lpw_ingress.sv rtl/lpw_egress_reject.sv rtl/lpw_egress_lane.sv rtl/lpw_egress_voq.sv \
  rtl/lpw_egress.sv dv/formal/arbiter/lpw_hdr_arbiter_check.sv dv/formal/egress/lpw_egress_lane_check.sv \
  dv/unit/msgpath/msgpath_binds.sv
MSGPATH_DEPS := $(RTL_SRCS) dv/unit/msgpath/msgpath_tb_pkg.sv $(filter dv/%,$(MSGPATH_RTL))

# $(call msgpath_build,variant,testbench,flags)
define msgpath_build
$(BUILD)/msgpath/$(1)/$(2): $(MSGPATH_DEPS) dv/unit/msgpath/$(2).sv
	$$(call vl_binary,$$(@D),$(2),$(MSGPATH_RTL) dv/unit/msgpath/msgpath_tb_pkg.sv dv/unit/msgpath/$(2).sv,$(3))
endef

# $(call msgpath_test,name,variant,testbench,test,seed)
define msgpath_test
TESTS += msgpath_$(1)

test-msgpath_$(1): $(BUILD)/msgpath/$(2)/$(3)
	$$(call vl_run,msgpath_$(1),$$<,+test=$(4) +seed=$(5))
endef

$(eval $(call msgpath_build,ingress,tb_lpw_ingress,))
$(eval $(call msgpath_build,ingress_small,tb_lpw_ingress,-GPayReadyPercent=15))
$(eval $(call msgpath_build,egress,tb_lpw_msgpath,))
$(eval $(call msgpath_build,egress_small,tb_lpw_msgpath,-GVoqDepth=4 -GVoqMsgs=4 -GRejFifoDepth=4 -GCancelQueueDepth=2))
$(eval $(call msgpath_build,egress_deep,tb_lpw_msgpath,-GVoqDepth=16))

# arbiter and strategy ports
$(eval $(call msgpath_test,arb_random,ingress,tb_lpw_ingress,random,1))
$(eval $(call msgpath_test,arb_fair,ingress,tb_lpw_ingress,fair,2))
$(eval $(call msgpath_test,arb_starve,ingress,tb_lpw_ingress,starve,3))
$(eval $(call msgpath_test,arb_reset,ingress,tb_lpw_ingress,reset,4))
$(eval $(call msgpath_test,arb_small_random,ingress_small,tb_lpw_ingress,random,5))
$(eval $(call msgpath_test,arb_readback,ingress,tb_lpw_ingress,readback,6))

# egress through the ingress
$(eval $(call msgpath_test,egress_latency,egress,tb_lpw_msgpath,latency,1))
$(eval $(call msgpath_test,egress_random,egress,tb_lpw_msgpath,random,2))
$(eval $(call msgpath_test,egress_stall,egress,tb_lpw_msgpath,stall,3))
$(eval $(call msgpath_test,egress_backpressure,egress,tb_lpw_msgpath,backpressure,4))
$(eval $(call msgpath_test,egress_rejstall,egress,tb_lpw_msgpath,rejstall,5))
$(eval $(call msgpath_test,egress_walker,egress,tb_lpw_msgpath,walker,6))
$(eval $(call msgpath_test,egress_reset,egress,tb_lpw_msgpath,reset,7))
$(eval $(call msgpath_test,egress_small_random,egress_small,tb_lpw_msgpath,random,8))
$(eval $(call msgpath_test,egress_small_rejstall,egress_small,tb_lpw_msgpath,rejstall,9))

# payload queues per (port, session)
# Drop and stall-other queue more than one message behind a held lane, which takes 16 beats a queue.
$(eval $(call msgpath_test,voq_hol,egress,tb_lpw_msgpath,hol,10))
$(eval $(call msgpath_test,voq_drop,egress_deep,tb_lpw_msgpath,drop,11))
$(eval $(call msgpath_test,voq_head_abort,egress,tb_lpw_msgpath,headabort,12))
$(eval $(call msgpath_test,voq_stall_other,egress_deep,tb_lpw_msgpath,stallother,13))
$(eval $(call msgpath_test,voq_late_cuts,egress,tb_lpw_msgpath,latecut,14))
$(eval $(call msgpath_test,voq_small_backpressure,egress_small,tb_lpw_msgpath,backpressure,15))
$(eval $(call msgpath_test,voq_late_fill,egress,tb_lpw_msgpath,latefill,16))

# kill barrier against a grant, the kill in the cycle before, the same cycle and the cycle after
$(eval $(call msgpath_test,egress_kill_before,egress,tb_lpw_msgpath,killbefore,17))
$(eval $(call msgpath_test,egress_kill_same,egress,tb_lpw_msgpath,killsame,18))
$(eval $(call msgpath_test,egress_kill_after,egress,tb_lpw_msgpath,killafter,19))
