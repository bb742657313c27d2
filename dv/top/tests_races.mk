# Review rows taken to the ports: a move racing feed updates, and a framing replace beside a report
TOP_TESTS += \
  top_tb_move_feed_race:small:+test=move_feed_race,+seed=71 \
  top_tb_framing_replace_report:small:+test=framing_replace_report,+seed=72
