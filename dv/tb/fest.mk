# RETIMED PASSES WITHOUT A SEED
# Written by dv/tb/gen_fest.py into the top-level suite.
TOP_TESTS += retimed_noseed_ppm retimed_noseed_zps_off retimed_seed_kept retimed_noseed_next
