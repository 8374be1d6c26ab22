# SLIP TESTS
# Written by dv/tb/gen_slip.py into the top-level suite.
TOP_TESTS += retimed_slip_limit retimed_slip_short_pad retimed_tail_next retimed_tail_start \
	retimed_tail_buffer_end
