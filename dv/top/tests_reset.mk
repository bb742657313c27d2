# Reset in mid-transfer on each kind of port, with every input port accessed in cycle 0 after it
TOP_TESTS += \
  top_tb_reset_strategy:small:+test=reset_strategy \
  top_tb_reset_report:small:+test=reset_report \
  top_tb_reset_feed:small:+test=reset_feed \
  top_tb_reset_audit:small:+test=reset_audit \
  top_tb_reset_reject:small:+test=reset_reject \
  top_tb_reset_control:small:+test=reset_control
