# ADAPTATION TESTS
# Written by dv/tb/gen_adapt.py into the top-level suite.
TOP_TESTS += adapt_start eq_delay_long lms_source_reset lms_source_replay freeze_alignment

$(BUILD)/top/stim/stamp: dv/tb/gen_adapt.py
