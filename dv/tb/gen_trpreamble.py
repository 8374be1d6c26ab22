import crb_model as cm
import gen_loops as gl
import gen_trfreeze as tf

# CLIPPED PREAMBLE
# The clipping of retimed_frozen_pairs, stopped at the last beat before
# TR_SWITCH. Every pair the estimate can use lies before it, and the lock
# rule judges the decisions from TR_SWITCH on, where a clipped sample would
# be decided wrong by the input's own error.
CLIP_LAST_BEAT = tf.SWITCH // cm.LANES - 1
PREAMBLE_PPM = (-300.0, 300.0)
PREAMBLE_DRAWS = 8  # per offset


def clipped_preamble():
    """Full-scale samples on every eighth beat from beat 17 to the last beat before TR_SWITCH."""
    event = tf.full_scale(tf.FROZEN_FIRST_BEAT, CLIP_LAST_BEAT, tf.FROZEN_PERIOD_BEATS)
    _, first, last, _, period = event
    clipped = range(first, last + 1, int(period))
    if clipped[-1] >= tf.SWITCH:
        raise cm.ModelError(f"sample {clipped[-1]} is clipped at or after TR_SWITCH")
    return event


# TESTS
def test_retimed_frozen_preamble(stim, rng):
    """Retimed passes without a seed whose frozen beats lie on the preamble alone.

    Lane 3 is clipped at the rail of its own sign on beats 17, 25, 33 and 41,
    and saturation freezes timing on each clipped beat and the one after it,
    so every pair with a beat among them is frozen. No sample from TR_SWITCH
    on is clipped, so every byte must come out right with no erasure.
    """
    delay = tf.common_setup(stim)
    passes = 0
    for ppm in PREAMBLE_PPM:
        for draw in range(PREAMBLE_DRAWS):
            phase = tf.draw_phase(rng, tf.FROZEN_PHASE)
            name = f"preamble{passes}_{int(ppm):+d}"
            tf.judged_pass(stim, rng, delay, name, ppm, phase, gl.LOCK_PREAMBLE, tf.SWITCH,
                           [clipped_preamble()], tf.SAT_KIND)
            passes += 1
    stim.add(f"XLIVE {passes:x}")


TESTS = {
    "retimed_frozen_preamble": test_retimed_frozen_preamble,
}


def register(space):
    """Add the clipped-preamble retimed test to gen_top's table."""
    space["TESTS"].update(TESTS)
