# SLIPS IN AN ASPERITY TAIL AND HALF-UI STEPS
# Written by dv/tb/gen_sliptail.py into the top-level suite.
TOP_TESTS += slip_asperity_tail slip_half_ui
