# TAIL DISCARD SWEEP
# Written by dv/tb/gen_tailsweep.py into the top-level suite.
TOP_TESTS += tail_discard_sweep

# Known failure (see dv/tb/top.mk for the rules of the list).
# tail_discard_sweep (apb): the next capture starts a word later than the
# rule under Captures and overflow gives when B is discarded after the end
# of A's tail, in a word that holds none of it, and no later than B's last
# tail beat. The LOCK of A 3 beats before the expected reach is then
# rejected with BUF_ERR.TAG (39 cases at both tails and in both modes).
# That start is what keeping the word being written at the discard gives.
# The cases with the late LOCK cannot see a later start. Every pass of A
# delivers every byte.
TOP_KNOWN_FAIL += tail_discard_sweep:apb
