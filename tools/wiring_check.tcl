# Wiring faults of the routed layout, for the corner report: opens, dead ends, rings and joints by metal
append_line $report "wiring faults [check_wiring]"
