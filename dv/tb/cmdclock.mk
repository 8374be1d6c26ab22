# BUFFER COMMAND CLOCK TEST
# Written by dv/tb/gen_cmdclock.py into the top-level suite.
TOP_TESTS += command_clock
