# RECORD readback of the next never-used pointer swept around the grant of the order that takes it
TOP_TESTS += \
  top_tb_readback_fresh:small:+test=readback_fresh
