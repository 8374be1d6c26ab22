# RETIMED PASSES WITH FROZEN PAIRS AND SHORT ESTIMATES
# Written by dv/tb/gen_trfreeze.py into the top-level suite.
TOP_TESTS += retimed_frozen_pairs retimed_short_estimate retimed_spare_estimate retimed_half_frozen_pair
