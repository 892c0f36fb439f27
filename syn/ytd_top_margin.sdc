# MARGIN
# Synthesis builds for 100 ps inside the period and trades only the rest for
# area. The reports are taken at the full period, with this uncertainty
# removed again.
set_clock_uncertainty -setup 100 [get_clocks clk]
