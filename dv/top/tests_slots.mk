# Ops of one key, position or set a few slots apart, inside the table forwarding windows
TOP_TESTS += \
  top_tb_fill_between_slots:small:+test=fill_between_slots \
  top_tb_replace_below_filled_slots:small:+test=replace_below_filled_slots \
  top_tb_position_reuse:small:+test=position_reuse \
  top_tb_replace_after_new:small:+test=replace_after_new \
  top_tb_dup_token_slots_apart:small:+test=dup_token_slots_apart \
  top_tb_commit_one_port:small:+test=commit_one_port \
  top_tb_feed_grant_offsets:small:+test=feed_grant_offsets \
  top_tb_readback_position_load:small:+test=readback_position_load,+seed=41 \
  top_tb_replace_credit_after_fill:small:+test=replace_credit_after_fill \
  top_tb_two_misses_slots_apart:small:+test=two_misses_slots_apart \
  top_tb_fill_behind_replace:small:+test=fill_behind_replace \
  top_tb_orders_one_position_slots_apart:small:+test=orders_one_position_slots_apart \
  top_tb_hold_replay_bound:small:+test=hold_replay_bound \
  top_tb_two_writes_one_window:small:+test=two_writes_one_window \
  top_tb_index_bucket_slots:small:+test=index_bucket_slots \
  top_tb_slot_random_s51:small:+test=slot_random,+seed=51 \
  top_tb_slot_random_s52:small:+test=slot_random,+seed=52 \
  top_tb_slot_random_s53:small:+test=slot_random,+seed=53 \
  top_tb_same_key_random_s54:small:+test=same_key_random,+seed=54 \
  top_tb_same_key_random_s55:small:+test=same_key_random,+seed=55 \
  top_tb_same_key_random_s56:small:+test=same_key_random,+seed=56
