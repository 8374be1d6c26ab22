# FAULT SETTING COMMIT TESTS
# Written by dv/tb/gen_fltcfg.py into the top-level suite: fault settings
# changed by a COMMIT whose copy meets the first beat of a sector or the
# start of a replay pass, and by a reset just ahead of a sector.
TOP_TESTS += fault_settings_commit_edge fault_settings_replay_commit fault_settings_after_reset
