import numpy as np

import crb_model as cm
import fault_model as fm
import gen_loops as gl
import gen_retry as gr
import gen_trfreeze as tf
import gen_trpreamble as tp
import gen_trv as tv

# CLIPPED PREAMBLE UNDER A RECORDED SPAN
# Saturation is active on each clipped beat and the one after it, and the
# four runs lie within FLT_SPAN_MERGE of each other, so the capture records
# one span from the first clipped beat to the beat after the last.
SPAN_PPM = tp.PREAMBLE_PPM
SPAN_DRAWS = 8  # per offset
SPAN_PERIOD = tf.FROZEN_PERIOD_BEATS
SPAN_FIRST = tf.FROZEN_FIRST_BEAT
SPAN_LAST = SPAN_FIRST + SPAN_PERIOD * ((tp.CLIP_LAST_BEAT - SPAN_FIRST) // SPAN_PERIOD) + 1
SPAN_SETTING = cm.reset_value("ALT_SPAN")
MERGE_DISTANCE = cm.reset_value("FLT_SPAN_MERGE")
CLIPPED_CODE = 31
PASS_STATUS = tv.LOCKED_PASS | tv.SECT_FAULT | tf.SAT_KIND


def span_settings():
    return fm.FaultSettings(flt_sat=tf.SAT_WINDOW, flt_ta=cm.reset_value("FLT_TA"),
                            alt_flt_ta=cm.reset_value("ALT_FLT_TA"),
                            flt_drop=cm.reset_value("FLT_DROP"), flt_mask=tf.SAT_TIMING_ONLY,
                            flt_holdoff=0, flt_span_merge=MERGE_DISTANCE)


def clipped_codes(stim, sector):
    """The model's spans of the capture must be the one merged saturation span.

    The live word holds at 0 with the loop off, so the replica gives the
    captured codes. Returns the codes that the clipped samples carry.
    """
    codes, _ = gl.replica(sector).codes(sector.beats)
    faults = fm.sector_faults(codes, np.zeros(cm.LANES, dtype=np.int64), False, stim.active,
                              span_settings())
    want = [(SPAN_FIRST, SPAN_LAST, 1 << fm.SAT)]
    if faults.spans != want:
        raise cm.ModelError(f"{sector.name}: the model records spans {faults.spans}, not {want}")
    beats = range(SPAN_FIRST, tp.CLIP_LAST_BEAT + 1, SPAN_PERIOD)
    return [int(codes[beat, tf.FULL_SCALE_LANE]) for beat in beats]


def span_pass(stim, rng, delay, name, ppm, phase):
    """Capture with the loop off, check its recorded span, then judge the retimed pass."""
    data, sector = tf.common_sector(rng, name, ppm, phase, gl.LOCK_PREAMBLE, tf.SWITCH,
                                    [tp.clipped_preamble()])
    clipped = clipped_codes(stim, sector)
    if any(code != CLIPPED_CODE for code in clipped):
        raise cm.ModelError(f"{name}: clipped codes {clipped}, not {CLIPPED_CODE}")
    stim.note(f"{name}: lane {tf.FULL_SCALE_LANE} codes {clipped} on the clipped beats, "
              f"span {SPAN_FIRST} to {SPAN_LAST}")
    tag = tv.capture(stim, delay, sector, 0, tf.SWITCH)

    # One span, no overflow, never locked
    held = cm.BUF_LOCK_LOST | 1 << cm.BUF_SPAN_COUNT_LSB
    fields = cm.BUF_LOCK_LOST | cm.BUF_SPAN_OVERFLOW | cm.BUF_SPAN_COUNT_MASK
    stim.read(gr.top.BUF_STATUS, held, fields)

    tv.judged_replay(stim, data, sector, tag, PASS_STATUS, ctrl=gl.TR_LOOP_EN)


# TESTS
def test_retimed_span_preamble(stim, rng):
    """Retimed passes without a seed whose clipped preamble is a recorded span.

    The clipping of retimed_frozen_preamble with ALT_SPAN and FLT_SPAN_MERGE
    at their reset values. The pass flags every beat that the interpolator
    marks inside the span or its lead and freezes every loop there. The
    flagged beats and their guard lie on the preamble, so no data bit may
    be erased, and the pass posts FAULT and the saturation kind of its own
    detector.
    """
    if not SPAN_SETTING & 1:
        raise cm.ModelError("ALT_SPAN does not apply the recorded spans at reset")
    delay = tf.common_setup(stim)

    # A pass beat covers two captured beats where the pass has slipped back
    # by a sample, so the last flagged beat can be one past the span.
    reach = SPAN_LAST + 1 + stim.active.alt_erase_guard
    if cm.LANES * (reach + 1) > gl.LOCK_PREAMBLE:
        raise cm.ModelError(f"erasures up to beat {reach} reach past the preamble")
    stim.write(cm.ALT_SPAN, SPAN_SETTING)
    stim.write(cm.FLT_SPAN_MERGE, MERGE_DISTANCE)
    stim.commit()
    passes = 0
    for ppm in SPAN_PPM:
        for draw in range(SPAN_DRAWS):
            phase = tf.draw_phase(rng, tf.FROZEN_PHASE)
            name = f"span{passes}_{int(ppm):+d}"
            span_pass(stim, rng, delay, name, ppm, phase)
            passes += 1
    stim.add(f"XLIVE {passes:x}")


TESTS = {
    "retimed_span_preamble": test_retimed_span_preamble,
}


def register(space):
    """Add the recorded-span preamble retimed test to gen_top's table."""
    space["TESTS"].update(TESTS)
