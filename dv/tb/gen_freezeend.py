import crb_model as cm
import gen_loops as gl
import gen_trfreeze as tf
import gen_trownfreeze as to

# SATURATION ENDING NEAR TR_SWITCH
# Lane 3 of beats 17, 19, ... up to an odd last beat is clipped, so that
# saturation in one-beat windows freezes timing on beats 17 to one past the
# last clipped beat. The last fault beat runs from 34 to 48, across the
# twelve beats whose tracking errors are formed after TR_SWITCH, while
# acquisition still uses beats 45 to 47.
FIRST_BEAT = 17
LAST_FAULT_BEATS = tuple(range(34, 49, 2))
PERIOD_BEATS = 2
PHASES = 2  # start phases per last fault beat
PHASE_LIMIT = 0.4  # UI either way


def live_pass(stim, rng, delay, name, last_fault):
    """A live pass at 0 ppm that must deliver every byte, lock and meet the lock rule."""
    offset = tf.draw_phase(rng, PHASE_LIMIT)
    clipping = tf.full_scale(FIRST_BEAT, last_fault - 1, PERIOD_BEATS)
    data, sector = tf.common_sector(rng, name, 0.0, offset, gl.LOCK_PREAMBLE, tf.SWITCH,
                                    [clipping])
    sector.check_lock = True
    sector.lock_from = gl.LOCK_SYMBOL
    _, _, saturated = to.saturation_only(stim, sector, to.own_settings())
    if saturated != list(range(FIRST_BEAT, last_fault + 1)):
        raise cm.ModelError(f"{name}: saturation on beats {saturated}")
    tag = stim.take_tag()
    stim.note(f"{name}: live at 0 ppm, start {offset:+.2f} UI, saturation freezes timing on "
              f"beats {FIRST_BEAT} to {last_fault}, TR_CTRL 3, tag {tag}")
    to.play_live(stim, data, tag, sector, delay)


# TESTS
def test_live_freeze_acquisition_end(stim, rng):
    """Live passes whose saturation freezes timing from beat 17 to near TR_SWITCH.

    The last frozen beat runs from 34 to 48 at TR_SWITCH 384, at two start
    phases each. Acquisition must take the errors of the free beats up to
    47 and tracking those from beat 48 on, each by its own beat's freeze,
    which the loop-freeze checker holds the design to. Every pass must
    deliver every byte unerased, set LOCKED and meet the live lock rule.
    """
    delay = tf.common_setup(stim)
    passes = 0
    for last_fault in LAST_FAULT_BEATS:
        for _ in range(PHASES):
            live_pass(stim, rng, delay, f"end{passes}_{last_fault}", last_fault)
            passes += 1
    stim.add("XLIVE 0")


TESTS = {
    "live_freeze_acquisition_end": test_live_freeze_acquisition_end,
}


def register(space):
    """Add the live freeze test at the end of acquisition to gen_top's table."""
    space["TESTS"].update(TESTS)
