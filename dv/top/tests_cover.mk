# Stimulus for the coverage target: register readbacks, error responses, counter clear
TOP_TESTS += \
  top_tb_cover_registers:small:+test=cover_registers
