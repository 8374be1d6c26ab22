# CAPTURE TAIL TESTS
# Written by dv/tb/gen_tail.py into the top-level suite.
TOP_TESTS += tail_held_exact tail_retimed_ppm tail_next_sector tail_zero tail_buffer_end
