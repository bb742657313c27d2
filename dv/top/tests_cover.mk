# Stimulus for the coverage target: register readbacks, error responses, counter clear,
# a close racing a cancel or replace
TOP_TESTS += \
  top_tb_cover_registers:small:+test=cover_registers \
  top_tb_cover_close_ahead:small:+test=cover_close_ahead
