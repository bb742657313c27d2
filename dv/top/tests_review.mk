# Cases of the retimed schedule review, and a reset that reuses message numbers
TOP_TESTS += \
  top_tb_reset_inflight_reuse:small:+test=reset_inflight_reuse \
  top_tb_report_before_insert:small:+test=report_before_insert \
  top_tb_report_hold_ports:small:+test=report_hold_ports \
  top_tb_release_replay:small:+test=release_replay \
  top_tb_feed_phase_full_load:small:+test=feed_phase_full_load,+seed=61 \
  top_tb_late_abort_bound:small:+test=late_abort_bound \
  top_tb_pass_limit:small:+test=pass_limit
