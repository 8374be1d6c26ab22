# DEFECT SPAN TESTS
# Written by dv/tb/gen_spans.py into the top-level suite: spans that stay
# with their own sector when a short sector follows at the minimum gap, and
# one span per asperity.
TOP_TESTS += spans_follow_1 spans_follow_8 spans_follow_64 spans_follow_79 random_spans spans_asperity
