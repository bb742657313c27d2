# Egress: full buffers, drop entries, cuts, stall timeout, lane picks and hold, kill and reset against busy lanes, late-abort depth
TOP_TESTS += \
  top_tb_egress_full_random:small:+test=egress_full_random,+seed=31 \
  top_tb_egress_full_random_s34:small:+test=egress_full_random,+seed=34 \
  top_tb_egress_full_random_s44:small:+test=egress_full_random,+seed=44 \
  top_tb_egress_full_random_s45:small:+test=egress_full_random,+seed=45 \
  top_tb_egress_drop_between:small:+test=egress_drop_between \
  top_tb_egress_cut_at_head:small:+test=egress_cut_at_head \
  top_tb_egress_stall_lane:small:+test=egress_stall_lane \
  top_tb_egress_lane_round_robin:small:+test=egress_lane_round_robin \
  top_tb_egress_kill_busy:small:+test=egress_kill_busy,+seed=32 \
  top_tb_egress_kill_busy_s35:small:+test=egress_kill_busy,+seed=35 \
  top_tb_egress_kill_random:small:+test=egress_kill_random,+seed=36 \
  top_tb_egress_reset_full:small:+test=egress_reset_full \
  top_tb_egress_first_beat_after_full:small:+test=egress_first_beat_after_full \
  top_tb_egress_first_beat_drop:small:+test=egress_first_beat_drop \
  top_tb_egress_first_beat_cut:small:+test=egress_first_beat_cut \
  top_tb_egress_abort_gate:small:+test=egress_abort_gate \
  top_tb_egress_buffer_limits:small:+test=egress_buffer_limits \
  top_tb_egress_reset_mid_message:small:+test=egress_reset_mid_message \
  top_tb_egress_cut_free:small:+test=egress_cut_free \
  top_tb_egress_walker_pick:small:+test=egress_walker_pick \
  top_tb_egress_abort_depth:small:+test=egress_abort_depth \
  top_tb_egress_drop_consecutive:small:+test=egress_drop_consecutive \
  top_tb_egress_drop_then_cut:small:+test=egress_drop_then_cut \
  top_tb_egress_stall_cut:small:+test=egress_stall_cut \
  top_tb_egress_lane_hold:small:+test=egress_lane_hold \
  top_tb_egress_reset_mid_record:small:+test=egress_reset_mid_record \
  top_tb_egress_kill_grant:small:+test=egress_kill_grant \
  top_tb_egress_abort_fill:small:+test=egress_abort_fill
