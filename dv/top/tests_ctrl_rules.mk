# Control, audit and check rules
TOP_TESTS += \
  top_tb_ctrl_release_events:small:+test=ctrl_release_events \
  top_tb_ctrl_table_read_zero:small:+test=ctrl_table_read_zero \
  top_tb_ctrl_mode_range:small:+test=ctrl_mode_range \
  top_tb_ctrl_disabled_credit:small:+test=ctrl_disabled_credit \
  top_tb_ctrl_commit_once:small:+test=ctrl_commit_once \
  top_tb_ctrl_copy_length:small:+test=ctrl_copy_length \
  top_tb_ctrl_replace_instrument:small:+test=ctrl_replace_instrument
