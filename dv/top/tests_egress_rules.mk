# Egress rules at the cycle: the stalled tail, walker cancels on a lane, the late-abort reject push
TOP_TESTS += \
  top_tb_egress_stall_late_beat:small:+test=egress_stall_late_beat \
  top_tb_egress_walker_beats:small:+test=egress_walker_beats,+seed=51 \
  top_tb_egress_walker_beats_s52:small:+test=egress_walker_beats,+seed=52 \
  top_tb_egress_walker_release_edge:small:+test=egress_walker_release_edge \
  top_tb_egress_abort_push:small:+test=egress_abort_push
