import crb_model as cm
import fault_model as fm
import gen_loops as gl
import gen_trfreeze as tf
import gen_trownfreeze as to
import gen_trv as tv

# CLIPPED PREAMBLE AT THE PEAK-SAMPLED POINT
# Lane 3 of every other beat from beat 17 is clipped. At this operating
# point that sample lies near the positive peak of the preamble, so it
# clips at +31. Saturation in one-beat windows covers each clipped beat and
# the one after it.
FIRST_BEAT = tv.SLEW_BEAT_OFF + 1
PERIOD_BEATS = 2
ALL_PAIRS_LAST_BEAT = tf.SWITCH // cm.LANES - 1  # every pair up to B - 1 frozen
EARLY_PAIRS_LAST_BEAT = 35  # pairs up to 37 frozen, 38 to B - 1 free
FIRST_PAIR = tv.SLEW_BEAT_OFF + 2
LAST_PAIR = tf.SWITCH // cm.LANES - 1
CLIPPED_CODE = 31

# Retimed passes, each draw a live pass and four captures
DRAW_PPM = (-300.0, 300.0, -300.0, 300.0)
OWN_DRAWS = 8
EARLY_DRAWS = 8
PHASE_LIMIT = 0.4  # UI either way
PHASE_DRAWS = 8  # tries at a start phase whose clipped samples are all at +31

# Live passes whose freeze ends near TR_SWITCH
END_LAST_BEATS = tuple(range(35, 46, 2))  # last clipped beat
END_DRAWS = 8


def clipping(last_beat):
    return tf.full_scale(FIRST_BEAT, last_beat, PERIOD_BEATS)


def peak_point(stim):
    """FIR table and zero-phase-start target of the peak-sampled point, with the decision checks
    aligned to it."""
    delay = to.operating_point(stim, gl.PEAK_PHASE)
    stim.centre = gl.PEAK_PHASE
    return delay


def peak_sector(rng, name, ppm, offset, last_beat):
    return tf.common_sector(rng, name, ppm, to.wrapped(gl.PEAK_PHASE + offset), gl.LOCK_PREAMBLE,
                            tf.SWITCH, [clipping(last_beat)])


def clipped_codes(sector, last_beat):
    codes, _ = gl.replica(sector).codes(sector.beats)
    return {int(codes[beat, tf.FULL_SCALE_LANE])
            for beat in range(FIRST_BEAT, last_beat + 1, PERIOD_BEATS)}


def check_capture(stim, sector, last_beat):
    """The model must show saturation alone on the clipped beats and the beat after each.

    Pair e is beats e - 1 and e. Pairs up to last_beat + 2 must be frozen and
    every later pair up to B - 1 free. Returns SECT_STATUS [19:16] as the
    model gives it.
    """
    _, faults, saturated = to.saturation_only(stim, sector, to.own_settings())
    if saturated != list(range(FIRST_BEAT, last_beat + 2)):
        raise cm.ModelError(f"{sector.name}: saturation on beats {saturated}")
    active = faults.active[:, fm.SAT]
    for pair in range(FIRST_PAIR, LAST_PAIR + 1):
        frozen = bool(active[pair - 1 : pair + 1].any())
        if frozen != (pair <= last_beat + 2):
            raise cm.ModelError(f"{sector.name}: pair {pair} frozen {frozen}")
    return faults.kinds << 16


def live_pass(stim, rng, delay, name, last_beat):
    """A live pass at 0 ppm with the loop and zero-phase start on that must deliver every byte."""
    offset = tf.draw_phase(rng, PHASE_LIMIT)
    data, sector = peak_sector(rng, name, 0.0, offset, last_beat)
    tag = stim.take_tag()
    stim.note(f"{name}: live at 0 ppm, start {offset:+.2f} UI from the peak-sampled point, "
              f"lane {tf.FULL_SCALE_LANE} clipped on beats {FIRST_BEAT} to {last_beat}, "
              f"TR_CTRL 3, tag {tag}")
    to.play_live(stim, data, tag, sector, delay)


def retimed_pass(stim, rng, delay, name, ppm, last_beat):
    """Capture with the loop off, then a retimed pass with TR_CTRL 1 judged by every check."""
    for _ in range(PHASE_DRAWS):
        offset = tf.draw_phase(rng, PHASE_LIMIT)
        data, sector = peak_sector(rng, name, ppm, offset, last_beat)
        if clipped_codes(sector, last_beat) == {CLIPPED_CODE}:
            break
    else:
        raise cm.ModelError(f"{name}: no start phase clips lane {tf.FULL_SCALE_LANE} at +31")
    kinds = check_capture(stim, sector, last_beat)
    stim.note(f"{name}: start {offset:+.2f} UI from the peak-sampled point, lane "
              f"{tf.FULL_SCALE_LANE} at +{CLIPPED_CODE} on beats {FIRST_BEAT}, "
              f"{FIRST_BEAT + PERIOD_BEATS}, ..., {last_beat}")
    tag = tv.capture(stim, delay, sector, 0, tf.SWITCH)
    tv.judged_replay(stim, data, sector, tag, tv.LOCKED_PASS | kinds, ctrl=gl.TR_LOOP_EN)


def retimed_draws(stim, rng, prefix, draws, last_beat):
    tf.common_setup(stim)
    delay = peak_point(stim)
    passes = 0
    for draw in range(draws):
        live_pass(stim, rng, delay, f"{prefix}_live{draw}", last_beat)
        for ppm in DRAW_PPM:
            retimed_pass(stim, rng, delay, f"{prefix}{passes}_{int(ppm):+d}", ppm, last_beat)
            passes += 1
    stim.add(f"XLIVE {passes:x}")


# TESTS
def test_retimed_own_frozen_peak(stim, rng):
    """Retimed passes at the peak-sampled point whose own saturation freezes every preamble pair.

    Lane 3 of beats 17, 19, ..., 47 is at +31, so saturation freezes timing
    on beats 17 to 48 and no pair up to B - 1 is free. Each draw plays a
    live pass at 0 ppm, which must deliver every byte, and four captures at
    -300 and +300 ppm replayed retimed. Each retimed pass must lock from
    TR_SWITCH on and deliver every byte with no erasure.
    """
    retimed_draws(stim, rng, "peak_own", OWN_DRAWS, ALL_PAIRS_LAST_BEAT)


def test_retimed_late_pairs_free(stim, rng):
    """As retimed_own_frozen_peak, with lane 3 at +31 on beats 17 to 35 only.

    Saturation freezes timing on beats 17 to 36, so pairs up to 37 are
    frozen and pairs 38 to B - 1 are free.
    """
    retimed_draws(stim, rng, "late_free", EARLY_DRAWS, EARLY_PAIRS_LAST_BEAT)


def freeze_end_pass(stim, rng, delay, name, last_beat):
    """A live pass at 0 ppm that must deliver every byte, lock and meet the lock rule."""
    offset = tf.draw_phase(rng, PHASE_LIMIT)
    data, sector = peak_sector(rng, name, 0.0, offset, last_beat)
    # A tentative decision at a clipped sample can be wrong at this operating
    # point, so the lock rule is judged from the first beat after the fault.
    sector.check_lock = True
    sector.lock_from = max(gl.LOCK_SYMBOL, cm.LANES * (last_beat + 2))
    _, _, saturated = to.saturation_only(stim, sector, to.own_settings())
    if saturated != list(range(FIRST_BEAT, last_beat + 2)):
        raise cm.ModelError(f"{name}: saturation on beats {saturated}")
    tag = stim.take_tag()
    stim.note(f"{name}: live at 0 ppm, start {offset:+.2f} UI from the peak-sampled point, "
              f"saturation freezes timing on beats {FIRST_BEAT} to {last_beat + 1}, TR_CTRL 3, "
              f"tag {tag}")
    to.play_live(stim, data, tag, sector, delay)


def test_live_freeze_end_peak(stim, rng):
    """Live passes at the peak-sampled point whose freeze ends a few beats before TR_SWITCH.

    Lane 3 of every other beat from 17 to a last beat of 35 to 45 is
    clipped, so saturation freezes timing on beats 17 to 36 up to 17 to 46.
    Every pass must deliver every byte unerased and meet the live lock
    rule from the beat after the fault, and the loop-freeze checker must
    stay quiet.
    """
    tf.common_setup(stim)
    delay = peak_point(stim)
    passes = 0
    for draw in range(END_DRAWS):
        for last_beat in END_LAST_BEATS:
            freeze_end_pass(stim, rng, delay, f"peak_end{passes}_{last_beat + 1}", last_beat)
            passes += 1
    stim.add("XLIVE 0")


TESTS = {
    "retimed_own_frozen_peak": test_retimed_own_frozen_peak,
    "retimed_late_pairs_free": test_retimed_late_pairs_free,
    "live_freeze_end_peak": test_live_freeze_end_peak,
}


def register(space):
    """Add the peak-sampled own-freeze and freeze-end tests to gen_top's table."""
    space["TESTS"].update(TESTS)
