# POSITION readback in the slot behind the order that allocated its way, idle and under full load
TOP_TESTS += \
  top_tb_readback_alloc:small:+test=readback_alloc \
  top_tb_readback_alloc_load_s71:small:+test=readback_alloc_load,+seed=71 \
  top_tb_readback_alloc_load_s72:small:+test=readback_alloc_load,+seed=72 \
  top_tb_readback_record_states:small:+test=readback_record_states
