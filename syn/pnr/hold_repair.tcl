# Hold repair after the clock tree

# Pad short paths past the default buffer limit. With 60 ps of clock
# uncertainty most register-to-register paths are short at the fast corner,
# and the default cap of a fifth of the instances leaves thousands unrepaired.
estimate_parasitics -placement
repair_timing -hold -max_buffer_percent 100 -hold_margin $::env(HOLD_SLACK_MARGIN) -verbose
detailed_placement
check_placement -verbose
