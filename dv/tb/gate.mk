# READ GATE AT THE RESET RELEASE
# Written by dv/tb/gen_gate.py into the top-level suite.
TOP_TESTS += reset_gate_edge
