import dataclasses

import numpy as np

import crb_model as cm
import gen_loops as gl
import gen_trfreeze as tf
import gen_trownfreeze as to
import gen_trv as tv

# SATURATION PATTERNS
# Each pattern clips samples of the preamble so that the pass's own
# saturation detector, with FLT_HOLDOFF in one pattern, freezes timing on a
# beat of every pair from b + 2 to B - 1. A lane of None is the lane other
# than FULL_SCALE_LANE whose samples on the clipped beats are all negative
# and furthest from zero, so that it clips at the negative rail.
NEGATIVE = None
ADC_MIN = -32
ADC_MAX = 31
FIRST_PAIR = tv.SLEW_BEAT_OFF + 2
LAST_PAIR = tf.SWITCH // cm.LANES - 1


@dataclasses.dataclass(frozen=True)
class Pattern:
    name: str
    lanes: tuple
    first_beat: int
    last_beat: int
    period_beats: int
    flt_sat: int
    saturated: tuple  # first and last beat of the fault, by the detector rule
    holdoff: int = 0

    @property
    def frozen(self):
        """First and last beat on which timing is frozen."""
        return self.saturated[0], self.saturated[1] + self.holdoff


PATTERNS = {
    p.name: p for p in (
        Pattern("negative_even", (NEGATIVE,), 18, 46, 2, 0x0101, (18, 47)),
        Pattern("every_beat", (tf.FULL_SCALE_LANE,), 17, 47, 1, 0x0101, (17, 48)),
        Pattern("two_lanes", (tf.FULL_SCALE_LANE, 5), 17, 47, 2, 0x0101, (17, 48)),
        Pattern("from_16", (tf.FULL_SCALE_LANE,), 16, 46, 2, 0x0101, (16, 47)),
        Pattern("to_46", (tf.FULL_SCALE_LANE,), 17, 45, 2, 0x0101, (17, 46)),
        Pattern("two_count", (tf.FULL_SCALE_LANE, 5), 17, 47, 2, 0x0102, (17, 48)),
        Pattern("window_4", (tf.FULL_SCALE_LANE,), 16, 40, 4, 0x0401, (16, 47)),
        Pattern("holdoff_7", (tf.FULL_SCALE_LANE,), 17, 39, 2, 0x0101, (17, 40), holdoff=7),
    )
}

# Passes per operating point, (pattern, disk ppm)
DEFAULT_PASSES = (
    ("negative_even", -300.0),
    ("every_beat", 300.0),
    ("two_lanes", -300.0),
    ("from_16", 300.0),
    ("to_46", -300.0),
    ("two_count", 300.0),
    ("window_4", -300.0),
    ("holdoff_7", 300.0),
)
PEAK_PASSES = (
    ("negative_even", 300.0),
    ("every_beat", -300.0),
    ("two_lanes", 300.0),
    ("to_46", 300.0),
    ("window_4", 300.0),
    ("holdoff_7", -300.0),
)


def clipped_events(pattern, lanes):
    return [(gl.EVENT_CODE, cm.LANES * pattern.first_beat + lane,
             cm.LANES * pattern.last_beat + lane, 0.0, float(cm.LANES * pattern.period_beats))
            for lane in lanes]


def clipped_beats(pattern):
    return range(pattern.first_beat, pattern.last_beat + 1, pattern.period_beats)


def negative_lane(sector, pattern):
    """Lane whose unclipped samples on the clipped beats are all negative, the most so."""
    codes, _ = gl.replica(sector).codes(sector.beats)
    beats = list(clipped_beats(pattern))
    highest = {lane: int(codes[beats, lane].max())
               for lane in range(cm.LANES) if lane != tf.FULL_SCALE_LANE}
    lane = min(highest, key=highest.get)
    if highest[lane] >= 0:
        raise cm.ModelError(f"{sector.name}: no lane is negative on every clipped beat")
    return lane


def add_clipping(sector, pattern):
    """Add the pattern's clipping to a sector built without it, and return its lanes."""
    lanes = tuple(negative_lane(sector, pattern) if lane is NEGATIVE else lane
                  for lane in pattern.lanes)
    sector.channel.events.extend(clipped_events(pattern, lanes))
    return lanes


def saturated_by_rule(codes, flt_sat):
    """Saturation of each beat by the detector rule, counted on the raw codes."""
    limit = flt_sat & 0xFF
    window = (flt_sat >> 8) & 0xFF or 1
    flags = ((codes == ADC_MIN) | (codes == ADC_MAX)).sum(axis=1)
    active = []
    count = 0
    previous = False
    for beat, flag_count in enumerate(flags):
        if beat % window == 0:
            previous = count >= limit and beat > 0
            count = 0
        count += int(flag_count)
        if limit and (count >= limit or previous):
            active.append(beat)
    return active


def frozen_by_rule(saturated, holdoff, beats):
    """Beats on which saturation and FLT_HOLDOFF freeze timing."""
    frozen = np.zeros(beats, dtype=bool)
    left = 0
    for beat in range(beats):
        if beat in saturated:
            frozen[beat] = True
            left = holdoff
        elif left:
            frozen[beat] = True
            left -= 1
    return frozen


def fault_settings(pattern):
    return dataclasses.replace(to.own_settings(), flt_sat=pattern.flt_sat,
                               flt_holdoff=pattern.holdoff)


def check_capture(stim, sector, pattern, lanes):
    """The model must freeze every pair up to B - 1 by saturation and holdoff alone.

    Returns the clipped codes and SECT_STATUS [19:16] as the model gives it.
    """
    codes, faults, saturated = to.saturation_only(stim, sector, fault_settings(pattern))
    first, last = pattern.saturated
    if saturated != list(range(first, last + 1)):
        raise cm.ModelError(f"{sector.name}: saturation on beats {saturated}")
    if saturated != saturated_by_rule(codes, pattern.flt_sat):
        raise cm.ModelError(f"{sector.name}: the model and the detector rule disagree")

    # Pair e is beats e - 1 and e
    frozen = frozen_by_rule(saturated, pattern.holdoff, sector.beats)
    first, last = pattern.frozen
    if [int(n) for n in np.flatnonzero(frozen)] != list(range(first, last + 1)):
        raise cm.ModelError(f"{sector.name}: timing frozen on beats {np.flatnonzero(frozen)}")
    if last > tf.SWITCH // cm.LANES:
        raise cm.ModelError(f"{sector.name}: the freeze reaches past beat B")
    for pair in range(FIRST_PAIR, LAST_PAIR + 1):
        if not frozen[pair - 1 : pair + 1].any():
            raise cm.ModelError(f"{sector.name}: pair {pair} is free")

    clipped = {lane: sorted({int(codes[beat, lane]) for beat in clipped_beats(pattern)})
               for lane in lanes}
    for lane, values in clipped.items():
        rails = [ADC_MIN] if pattern.lanes[lanes.index(lane)] is NEGATIVE else [ADC_MIN, ADC_MAX]
        if any(value not in rails for value in values):
            raise cm.ModelError(f"{sector.name}: lane {lane} clipped to {values}")
    return clipped, faults.kinds << 16


def set_pattern(stim, pattern):
    stim.write(cm.FLT_SAT, pattern.flt_sat)
    stim.write(cm.FLT_HOLDOFF, pattern.holdoff)
    stim.commit()


def live_pass(stim, rng, delay, name, pattern, point):
    """A live pass at 0 ppm with the loop and zero-phase start on must deliver every byte.

    The lanes are chosen at the start phase, so the zero-phase-start move
    can leave a lane picked for the negative rail clipped at the other one.
    """
    offset = tf.draw_phase(rng, to.OWN_PHASE)
    data, sector = tf.common_sector(rng, name, 0.0, to.wrapped(point + offset), gl.LOCK_PREAMBLE,
                                    tf.SWITCH)
    lanes = add_clipping(sector, pattern)
    tag = stim.take_tag()
    stim.note(f"{name}: live at 0 ppm, start {offset:+.2f} UI from the operating point "
              f"{point:+.2f} UI, pattern {pattern.name} on lanes {list(lanes)}, TR_CTRL 3, "
              f"tag {tag}")
    set_pattern(stim, pattern)
    to.play_live(stim, data, tag, sector, delay)


def frozen_pass(stim, rng, delay, name, pattern, ppm, offset, point):
    """Capture with the loop off, then a retimed pass with TR_CTRL 1 judged by every check."""
    data, sector = tf.common_sector(rng, name, ppm, to.wrapped(point + offset), gl.LOCK_PREAMBLE,
                                    tf.SWITCH)
    lanes = add_clipping(sector, pattern)
    clipped, kinds = check_capture(stim, sector, pattern, lanes)
    first, last = pattern.saturated
    stim.note(f"{name}: pattern {pattern.name}, FLT_SAT 0x{pattern.flt_sat:04x}, saturation on "
              f"beats {first} to {last}, FLT_HOLDOFF {pattern.holdoff}, timing frozen to beat "
              f"{pattern.frozen[1]}, start {offset:+.2f} UI from the operating point "
              f"{point:+.2f} UI, clipped codes by lane {clipped}")
    set_pattern(stim, pattern)
    tag = tv.capture(stim, delay, sector, 0, tf.SWITCH)
    tv.judged_replay(stim, data, sector, tag, tv.LOCKED_PASS | kinds, ctrl=gl.TR_LOOP_EN)


def operating_passes(stim, rng, delay, passes, point, suffix, count):
    offsets = to.draw_phases(rng)[:1]
    offsets += [tf.draw_phase(rng, to.OWN_PHASE) for _ in range(len(passes) - 1)]
    for (name, ppm), offset in zip(passes, offsets):
        pattern = PATTERNS[name]
        live_pass(stim, rng, delay, f"var_live_{name}{suffix}", pattern, point)
        frozen_pass(stim, rng, delay, f"var{count}_{name}{suffix}_{int(ppm):+d}", pattern, ppm,
                    offset, point)
        count += 1
    return count


# TESTS
def test_retimed_own_frozen_variants(stim, rng):
    """Retimed passes without a seed whose own saturation freezes every preamble pair.

    Each pattern of clipped preamble samples, and its holdoff, freezes
    timing on a beat of every pair up to B - 1 = 47 and on no beat past B. Every pattern is
    played first in a live pass at 0 ppm, which must deliver every byte, and
    then captured at -300 or +300 ppm and replayed retimed, which must lock
    from TR_SWITCH on and deliver every byte with no erasure.
    """
    delay = tf.common_setup(stim)
    count = operating_passes(stim, rng, delay, DEFAULT_PASSES, 0.0, "", 0)

    # Peak-sampled operating point
    delay = to.operating_point(stim, gl.PEAK_PHASE)
    count = operating_passes(stim, rng, delay, PEAK_PASSES, gl.PEAK_PHASE, "_peak", count)
    stim.add(f"XLIVE {count:x}")


TESTS = {
    "retimed_own_frozen_variants": test_retimed_own_frozen_variants,
}


def register(space):
    """Add the retimed own-freeze variants test to gen_top's table."""
    space["TESTS"].update(TESTS)
