# LIVE PASSES WITH A TIMING FREEZE ENDING NEAR TR_SWITCH
# Written by dv/tb/gen_freezeend.py into the top-level suite.
TOP_TESTS += live_freeze_acquisition_end
