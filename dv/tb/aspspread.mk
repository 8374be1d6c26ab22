# RECOVERY FROM ASPERITIES SPREAD OVER THE DATA
# Written by dv/tb/gen_aspspread.py into the top-level suite.
TOP_TESTS += asperity_spread_recovery asperity_spread_retimed
