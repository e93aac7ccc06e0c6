# Hold repair beyond the flow's buffer cap
# Every data pin of a memory macro needs its hold time plus the clock uncertainty over a flop's
# clock-to-output time, so hold repair pads thousands of pins and can stop at the flow's cap of 20% of
# the cells. This second pass may add more, with the flow's hold margin, then legalizes them.
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -setup_margin $::env(SETUP_SLACK_MARGIN) \
  -max_buffer_percent 60 -verbose
detailed_placement
