FEED_FILES := rtl/lpw_pkg.sv rtl/lpw_prims.f rtl/lpw_refprice.sv rtl/lpw_lookup.sv dv/unit/feed/tb_lpw_feed.sv
FEED_SRCS := $(RTL_SRCS) $(filter-out %.f,$(FEED_FILES))

$(BUILD)/feed/tb_lpw_feed: $(FEED_SRCS)
	$(call vl_binary,$(@D),tb_lpw_feed,$(FEED_FILES),-GInstBuckets=4)

TESTS += feed_random feed_random_s2

test-feed_random: $(BUILD)/feed/tb_lpw_feed
	$(call vl_run,feed_random,$<,+seed=1 +cycles=20000)

test-feed_random_s2: $(BUILD)/feed/tb_lpw_feed
	$(call vl_run,feed_random_s2,$<,+seed=2 +cycles=20000)
