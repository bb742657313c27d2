# Lane picks around a final beat released by its verdict
TOP_TESTS += \
  top_tb_lane_release_edge:small:+test=lane_release_edge,+seed=81
