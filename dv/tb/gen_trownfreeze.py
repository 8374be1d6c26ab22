import numpy as np

import crb_model as cm
import fault_model as fm
import gen_fest as gf
import gen_loops as gl
import gen_retry as gr
import gen_slip as gs
import gen_trfreeze as tf
import gen_trv as tv

# CLIPPING ON EVERY PREAMBLE PAIR
# Lane 3 of every other beat from the first beat of the first pair to the
# last beat before TR_SWITCH is clipped. With one full-scale code in
# one-beat windows, saturation is active on each clipped beat and the one
# after it, so it covers every beat from the first clipped one to the beat
# at TR_SWITCH, and every pair up to B - 1 has a frozen beat.
OWN_FIRST_BEAT = tv.SLEW_BEAT_OFF + 1
OWN_LAST_BEAT = tf.SWITCH // cm.LANES - 1
OWN_PERIOD_BEATS = 2
OWN_PPM = (-300.0, 300.0)
OWN_DRAWS = 4  # per offset
OWN_PHASE = 0.4  # UI either way
FAR_PHASE = 0.3  # the first draw of each offset lies beyond this
PASS_STATUS = tv.LOCKED_PASS | tf.SAT_KIND
LIVE_STATUS = gl.SECT_SYNC_FOUND | gl.SECT_LOCKED | tf.SAT_KIND


def own_clipping():
    return tf.full_scale(OWN_FIRST_BEAT, OWN_LAST_BEAT, OWN_PERIOD_BEATS)


def own_settings():
    return fm.FaultSettings(flt_sat=tf.SAT_WINDOW, flt_ta=cm.reset_value("FLT_TA"),
                            alt_flt_ta=cm.reset_value("ALT_FLT_TA"),
                            flt_drop=cm.reset_value("FLT_DROP"), flt_mask=tf.SAT_TIMING_ONLY,
                            flt_holdoff=0)


def saturation_only(stim, sector, settings):
    """Codes of a sector and the beats its saturation is active on, with no other fault."""
    codes, _ = gl.replica(sector).codes(sector.beats)
    faults = fm.sector_faults(codes, np.zeros(cm.LANES, dtype=np.int64), False, stim.active,
                              settings)
    if faults.active[:, fm.TA].any() or faults.active[:, fm.DROP].any():
        raise cm.ModelError(f"{sector.name}: a fault other than saturation is active")
    return codes, faults, [int(n) for n in np.flatnonzero(faults.active[:, fm.SAT])]


def check_capture(stim, sector):
    """The model must show saturation alone, on exactly the beats that freeze every pair.

    The live word holds at 0 while the capture is taken, so the replica gives
    the captured codes. Returns the codes of the clipped samples.
    """
    codes, faults, saturated = saturation_only(stim, sector, own_settings())
    if saturated != list(range(OWN_FIRST_BEAT, OWN_LAST_BEAT + 2)):
        raise cm.ModelError(f"{sector.name}: saturation on beats {saturated}")

    # Pairs e = b + 2 to B - 1, pair e being beats e - 1 and e
    last_pair = tf.SWITCH // cm.LANES - 1
    for pair in range(tv.SLEW_BEAT_OFF + 2, last_pair + 1):
        if not faults.active[pair - 1 : pair + 1, fm.SAT].any():
            raise cm.ModelError(f"{sector.name}: pair {pair} is free")

    clipped = [int(codes[beat, tf.FULL_SCALE_LANE])
               for beat in range(OWN_FIRST_BEAT, OWN_LAST_BEAT + 1, OWN_PERIOD_BEATS)]
    if any(code not in (-32, 31) for code in clipped):
        raise cm.ModelError(f"{sector.name}: clipped codes {clipped}")
    return clipped


def draw_phases(rng):
    """Start phases within OWN_PHASE either way, the first beyond FAR_PHASE."""
    far = float(np.round(rng.uniform(FAR_PHASE + 0.01, OWN_PHASE), 2))
    phases = [far if rng.integers(2) else -far]
    phases += [tf.draw_phase(rng, OWN_PHASE) for _ in range(OWN_DRAWS - 1)]
    return phases


def operating_point(stim, phase):
    """FIR table and zero-phase-start target of an operating point, as program_loops writes them."""
    table, delay = gl.equalizer(phase=phase)
    for tap, value in enumerate(table):
        stim.write(cm.EQ_COEF0 + 4 * tap, value & 0x3FF)
    stim.write(cm.TR_ZPS_TARGET, gl.zps_target(phase=phase))
    stim.commit()
    return delay


def wrapped(phase):
    return float(np.round((phase + 0.5) % 1.0 - 0.5, 2))


def play_live(stim, data, tag, sector, delay):
    """Play a live sector with the loop and zero-phase start on, and read its status and bytes."""
    gf.live_settings(stim, gl.TR_LOOP_EN | gl.TR_ZPS_EN, pattern=gs.MARK)
    gr.live_closed(stim, data, tag, sector, delay, allowed=[0] * tf.SECTOR_BYTES)
    stim.poll(gr.top.SECT_STATUS, tag | gl.SECT_SYNC_FOUND,
              0xFF | gl.SECT_SYNC_FOUND | tv.SECT_SYNC_MISS | cm.SECT_REPLAY, timeout=8000)
    stim.read(gr.top.SECT_STATUS, LIVE_STATUS | tag, gf.STATUS_FIELDS)
    stim.read(gr.top.SECT_BYTES, tf.SECTOR_BYTES)
    stim.wait(200)


def live_pass(stim, rng, delay, name, point=0.0):
    """A live pass at 0 ppm with the loop and zero-phase start on must deliver every byte."""
    offset = tf.draw_phase(rng, OWN_PHASE)
    data, sector = tf.common_sector(rng, name, 0.0, wrapped(point + offset), gl.LOCK_PREAMBLE,
                                    tf.SWITCH, [own_clipping()])
    tag = stim.take_tag()
    stim.note(f"{name}: live at 0 ppm, start {offset:+.2f} UI from the operating point "
              f"{point:+.2f} UI, TR_CTRL 3, tag {tag}")
    play_live(stim, data, tag, sector, delay)


def own_frozen_pass(stim, rng, delay, name, ppm, offset, point=0.0):
    """Capture with the loop off, then a retimed pass with TR_CTRL 1 judged by every check."""
    data, sector = tf.common_sector(rng, name, ppm, wrapped(point + offset), gl.LOCK_PREAMBLE,
                                    tf.SWITCH, [own_clipping()])
    clipped = check_capture(stim, sector)
    stim.note(f"{name}: start {offset:+.2f} UI from the operating point {point:+.2f} UI, "
              f"lane {tf.FULL_SCALE_LANE} codes {clipped} on the clipped beats")
    tag = tv.capture(stim, delay, sector, 0, tf.SWITCH)
    tv.judged_replay(stim, data, sector, tag, PASS_STATUS, ctrl=gl.TR_LOOP_EN)


# TESTS
def test_retimed_own_frozen_preamble(stim, rng):
    """Retimed passes without a seed whose own saturation freezes every preamble pair.

    Lane 3 of beats 17, 19, ..., 47 is clipped at the rail of its own sign,
    and saturation freezes timing alone, on beats 17 to 48. A live pass of
    such a sector at 0 ppm delivers every byte first. Captures at -300 and
    +300 ppm are then replayed retimed, and each pass must lock from
    TR_SWITCH on and deliver every byte with no erasure. Two more passes
    run at the peak-sampled operating point after its own live pass.
    """
    delay = tf.common_setup(stim)
    live_pass(stim, rng, delay, "own_live")
    passes = 0
    for ppm in OWN_PPM:
        for offset in draw_phases(rng):
            name = f"own{passes}_{int(ppm):+d}"
            own_frozen_pass(stim, rng, delay, name, ppm, offset)
            passes += 1

    # Peak-sampled operating point
    delay = operating_point(stim, gl.PEAK_PHASE)
    live_pass(stim, rng, delay, "own_live_peak", gl.PEAK_PHASE)
    for ppm in OWN_PPM:
        name = f"own{passes}_peak_{int(ppm):+d}"
        own_frozen_pass(stim, rng, delay, name, ppm, tf.draw_phase(rng, OWN_PHASE), gl.PEAK_PHASE)
        passes += 1
    stim.add(f"XLIVE {passes:x}")


TESTS = {
    "retimed_own_frozen_preamble": test_retimed_own_frozen_preamble,
}


def register(space):
    """Add the retimed own-freeze preamble test to gen_top's table."""
    space["TESTS"].update(TESTS)
