import dataclasses

import numpy as np

import channel as ch
import crb_model as cm
import fault_model as fm
import gen_retry as gr

# SETTINGS
MERGE = cm.reset_value("FLT_SPAN_MERGE")
SPAN_BYTES = 300
FOLLOW_GAP = 7  # low clocks, so the next sector enters 8 clocks after the last beat
DROP_T4 = 0x00040010  # envelope below 16 for 4 beats
SAT_WINDOW = 0x1008  # 8 full-scale codes in 16-beat windows
ASPERITY_TA = (200 << 16) | 400  # clear below 200, set above 400
AUTOLOCK_KINDS = 0x7  # saturation, asperity, dropout
DATA_START = 64 + 32  # first data symbol with the 64-symbol preamble
CAPTURE_OFF_WAIT = 24  # clocks after the first sector is queued: lead and 14 of its beats


# DEFECT SPANS
def fault_runs(active):
    """Runs of beats with a fault active: (first, last, kinds), unmoved."""
    any_active = active.any(axis=1)
    runs = []
    n = 0
    while n < len(any_active):
        if not any_active[n]:
            n += 1
            continue
        start = n
        kinds = 0
        while n < len(any_active) and any_active[n]:
            kinds |= sum(1 << kind for kind in range(3) if active[n, kind])
            n += 1
        runs.append((start, n - 1, kinds))
    return runs


def merged_spans(active, settings, distance, reach=0, moved=False):
    """Defect spans with a run of a shared kind that starts within distance beats merged.

    The first beat of a run is moved back as the specification rules. The
    run is merged into the span before it when its first active beat, or
    with moved its moved-back first beat, is at most distance + reach beats
    after that span's last beat.
    """
    need = (settings.flt_drop >> 16) & 0xFF or 1
    spans = []
    for start, last, kinds in fault_runs(active):
        first = start
        if active[start, fm.DROP]:
            first = min(first, start - need + 1)
        if active[start, fm.TA]:
            first = min(first, start - 1)
        first = max(first, spans[-1][1] + 1 if spans else 0, 0)
        starting = sum(1 << kind for kind in range(3) if active[start, kind])
        begin = first if moved else start
        if spans and spans[-1][2] & starting and begin <= spans[-1][1] + distance + reach:
            spans[-1] = (spans[-1][0], last, spans[-1][2] | kinds)
        else:
            spans.append((first, last, kinds))
    return spans


def robust_spans(faults, settings, margin=1):
    """Merged spans, or None when a run starts near the edge of the merge distance.

    The merge is judged on the moved-back first beat of the run. The cases
    are kept away from the edge, so that counting from its first active
    beat, margin beats either way, gives the same spans.
    """
    distance = settings.flt_span_merge
    readings = [merged_spans(faults.active, settings, distance, reach)
                for reach in range(-margin, margin + 1)]
    readings.append(merged_spans(faults.active, settings, distance, moved=True))
    if any(reading != readings[-1] for reading in readings):
        return None
    return readings[-1]


# SECTORS
def dropout_codes(codes, first_beat, beats, factor=0.05):
    """Codes of a sector with beats first_beat on scaled down to a dropout."""
    codes = np.array(codes, dtype=np.int64)
    low = slice(first_beat, first_beat + beats)
    codes[low] = np.rint(codes[low] * factor)
    return codes


def asperity_codes(codes, first_symbol, amplitude):
    """Codes with one asperity of the specification's model added, clipped to the ADC."""
    flat = np.array(codes, dtype=np.int64).reshape(-1)
    level = gr.asperity(len(flat), first_symbol, amplitude, 0.1 * gr.PREAMBLE_PEAK * ch.ADC_SCALE)
    flat = np.clip(np.rint(flat + level), cm.ADC_MIN, cm.ADC_MAX).astype(np.int64)
    return flat.reshape(-1, cm.LANES)


def with_codes(sector, codes):
    return gr.top.Sector(sector.data, sector.bits, codes, sector.mark_end, False)


def short_sector(rng, beats, dropout=None):
    """The first beats of a clean sector, with a dropout of (first beat, beats) if given."""
    sector = gr.fault_sector(rng, gr.top.random_data(rng, SPAN_BYTES))
    codes = sector.codes[:beats]
    if dropout is not None:
        codes = dropout_codes(codes, *dropout)
    return with_codes(sector, codes)


def sector_faults(stim, codes):
    return fm.sector_faults(codes, np.zeros(cm.LANES, dtype=np.int64), False, stim.active,
                            stim.faults)


# STIMULUS
def play_follow_on(stim, first, second, capture_second=True):
    """A live sector and a second one at the minimum gap, with what the model expects.

    Unless capture_second, capture is switched off while the first sector
    runs. Returns the tags and the faults of both.
    """
    tags = []
    faults = []
    for sector in (first, second):
        tag = stim.take_tag()
        _, sector_faults_seen = gr.expect_faulty(stim, sector.codes, tag, False)
        tags.append(tag)
        faults.append(sector_faults_seen)
    if len(first.codes) < 2 * CAPTURE_OFF_WAIT:
        raise cm.ModelError("the first sector ends before capture is switched off")

    gr.zero_beats(stim, gr.LEAD)
    gr.emit_beats(stim, first.codes, 1)
    if not capture_second:
        stim.wait(CAPTURE_OFF_WAIT)
        stim.write(gr.top.CTRL, 0)
    gr.zero_beats(stim, FOLLOW_GAP)
    gr.emit_beats(stim, second.codes, 1)
    gr.zero_beats(stim, 12)
    return tags, faults


def buffer_shows(stim, state, tag, spans):
    """BUF_STATUS of the held sector: state, tag, span count and overflow."""
    count = min(len(spans), cm.SPANS)
    value = state | (tag << 8) | (count << cm.BUF_SPAN_COUNT_LSB)
    if len(spans) > cm.SPANS:
        value |= cm.BUF_SPAN_OVERFLOW
    mask = (gr.BUF_STATE_MASK | cm.BUF_PENDING | gr.BUF_TAG_MASK | cm.BUF_SPAN_COUNT_MASK
            | cm.BUF_SPAN_OVERFLOW)
    stim.read(gr.top.BUF_STATUS, value, mask)


# TESTS
def follow_on_case(stim, rng, second_beats):
    """A dropout sector, then a sector of second_beats at the minimum gap.

    Both are captured. The second is short enough to end about when the
    first one's status is posted or before it, in which case its capture
    waits for that status. The first sector's dropout must auto-lock it
    with its own span, which discards the second capture, and a held replay
    must erase the recorded span from the lead ahead of it, where the
    replay's own detector, 4 beats late, does not reach.
    """
    gr.fault_setup(stim, SPAN_BYTES, drop=DROP_T4)
    stim.write(cm.FLT_AUTOLOCK, 0x04)
    stim.commit()
    data = gr.top.random_data(rng, SPAN_BYTES)
    drop_beat = DATA_START // cm.LANES + 150
    first = gr.fault_sector(rng, data)
    first = with_codes(first, dropout_codes(first.codes, drop_beat, 24))
    second = short_sector(rng, second_beats)

    stim.note(f"dropout sector, then a {second_beats}-beat sector at the minimum gap")
    tags, faults = play_follow_on(stim, first, second)
    spans = robust_spans(faults[0], stim.faults)
    if spans != [(drop_beat, drop_beat + 23, 1 << fm.DROP)] or faults[1].kinds:
        raise cm.ModelError("follow-on: expected one span on the dropout, in the first sector")
    stim.wait_sectors()
    gr.check_faulty(stim)
    buffer_shows(stim, gr.LOCKED, tags[0], spans)
    stim.read(gr.top.BUF_ERR, 0)

    stim.note(f"held replay of the dropout sector, span {spans[0][0]} to {spans[0][1]}")
    stim.live_spans = spans
    gr.zero_beats(stim, 800)
    replay, replay_faults = gr.expect_faulty(stim, first.codes, tags[0], True)
    gr.data_check(replay, data, replay_faults, "follow-on replay")
    lead = (stim.alt_span >> 4) & 0xF
    if replay_faults.flagged[spans[0][0] - lead : spans[0][0] + 3].any():
        raise cm.ModelError("follow-on: the replay's own detector covers the span lead")
    gr.command(stim, gr.REPLAY, tags[0])
    gr.wait_replays(stim)
    gr.check_faulty(stim)
    buffer_shows(stim, gr.LOCKED, tags[0], spans)
    gr.command(stim, gr.RELEASE, tags[0])
    stim.add("WQ", 0)


def test_spans_follow_1(stim, rng):
    follow_on_case(stim, rng, 1)


def test_spans_follow_8(stim, rng):
    follow_on_case(stim, rng, 8)


def test_spans_follow_64(stim, rng):
    follow_on_case(stim, rng, 64)


def test_spans_follow_79(stim, rng):
    follow_on_case(stim, rng, 79)


RANDOM_ROUNDS = 16
AUTOLOCK_CHOICES = (0x04, 0x01, 0x05, 0x07, 0x00)
MERGE_CHOICES = (0, 8, MERGE)


def random_span_sector(rng):
    """A sector with up to five dropouts and a saturation run, at most one per 50-beat slot."""
    preamble = int(rng.integers(8, 17)) * 8
    data = gr.top.random_data(rng, SPAN_BYTES)
    data_beat = (preamble + 32) // cm.LANES + 1
    slots = rng.permutation(6)
    drops = int(rng.integers(0, 6))
    saturation = drops < 5 and rng.random() < 0.4
    scale = None
    if saturation:
        slot = int(slots[drops])
        first = (preamble + 32) + cm.LANES * (50 * slot + 5)
        scale = (first, first + cm.LANES * int(rng.integers(10, 30)), 1.6)
    sector = gr.fault_sector(rng, data, preamble=preamble, scale=scale)
    codes = sector.codes
    for slot in slots[:drops]:
        codes = dropout_codes(codes, data_beat + 50 * int(slot) + 5, int(rng.integers(6, 17)))
    return with_codes(sector, codes)


def test_random_spans(stim, rng):
    """Span-carrying sectors, each followed by a short sector at the minimum gap.

    The short sector is captured in some rounds and runs with capture off
    in the others. A captured one that ends before the first sector's
    status is posted waits for it, so the first sector's auto-lock wins,
    and otherwise it becomes held. Either way the held sector must show
    its own span count and overflow, and be locked exactly when its own
    fault kinds match FLT_AUTOLOCK. Each round draws FLT_SPAN_MERGE from 0
    (no merge), 8 and the reset value.
    """
    gr.fault_setup(stim, SPAN_BYTES, sat=SAT_WINDOW, drop=DROP_T4)
    for round_index in range(RANDOM_ROUNDS):
        autolock = AUTOLOCK_CHOICES[int(rng.integers(0, len(AUTOLOCK_CHOICES)))]
        distance = MERGE_CHOICES[int(rng.integers(0, len(MERGE_CHOICES)))]
        stim.write(cm.FLT_AUTOLOCK, autolock)
        stim.write(cm.FLT_SPAN_MERGE, distance)
        stim.commit()
        stim.faults = dataclasses.replace(stim.faults, flt_span_merge=distance)
        for _ in range(100):
            first = random_span_sector(rng)
            second_beats = int(rng.integers(1, 80))
            capture_second = rng.random() < 0.5
            dropout = None
            if second_beats >= 16 and rng.random() < 0.5:
                dropout = (int(rng.integers(2, second_beats - 8)), 6)
            second = short_sector(rng, second_beats, dropout)
            first_faults = sector_faults(stim, first.codes)
            second_faults = sector_faults(stim, second.codes)
            if all(robust_spans(f, stim.faults) == f.spans for f in (first_faults, second_faults)):
                break
        else:
            raise cm.ModelError("random_spans: no draw keeps its spans apart from the merge distance")
        capture = "captured" if capture_second else "no capture"
        stim.note(f"round {round_index}: {len(first_faults.spans)} spans, kinds "
                  f"{first_faults.kinds:x}, then {second_beats} beats with "
                  f"{len(second_faults.spans)} spans, {capture}, FLT_AUTOLOCK 0x{autolock:02x}, "
                  f"FLT_SPAN_MERGE {distance}")
        tags, faults = play_follow_on(stim, first, second, capture_second)
        first_locks = faults[0].kinds & autolock & AUTOLOCK_KINDS
        held = 1 if capture_second and not first_locks else 0
        locked = faults[held].kinds & autolock & AUTOLOCK_KINDS
        stim.wait_sectors()
        gr.check_faulty(stim)
        buffer_shows(stim, gr.LOCKED if locked else gr.HELD, tags[held], faults[held].spans)
        if locked:
            gr.command(stim, gr.RELEASE, tags[held])
        stim.write(gr.top.CTRL, gr.CAPTURE_EN)


ASPERITY_BYTES = 600
ASPERITY_BEAT = 60  # data beat where the asperity of the single cases starts
ASPERITY_CODES = 64.0
ASPERITY_SECTORS = 40
PAIR_BEAT = 40  # data beat of the first asperity of a pair
PAIR_CODES = 48.0  # the second asperity of a pair
PAIR_MARGIN = 12  # beats beyond or short of the merge distance
PAIR_EDGE = 4  # beats that the pair's gap keeps from the merge distance
DRAWS = 100


def asperity_start(beat):
    return DATA_START + cm.LANES * beat


def clean_sector(stim, rng):
    """A sector on which no fault is active by itself, and the number of sectors redrawn."""
    for redrawn in range(DRAWS):
        sector = gr.fault_sector(rng, gr.top.random_data(rng, ASPERITY_BYTES))
        if not sector_faults(stim, sector.codes).kinds:
            return sector, redrawn
    raise cm.ModelError("spans_asperity: no clean sector drawn")


def distance_needed(faults, settings):
    """Smallest merge distance that leaves one span, or None past the field."""
    for distance in range(1 << 8):
        if len(merged_spans(faults.active, settings, distance, moved=True)) <= 1:
            return distance
    return None


def held_replay(stim, sector, tag, spans):
    stim.note("held replay with the recorded spans")
    stim.live_spans = spans
    gr.zero_beats(stim, 1200)
    gr.expect_faulty(stim, sector.codes, tag, True)
    gr.command(stim, gr.REPLAY, tag)
    gr.wait_replays(stim)
    gr.check_faulty(stim)


def locked_sector(stim, sector, spans, replay):
    """A live sector locked with its recorded spans, replayed held when asked, then released."""
    tag = stim.next_tag
    gr.live_faulty(stim, sector)
    stim.wait_sectors()
    gr.check_faulty(stim)
    buffer_shows(stim, gr.LOCKED, tag, spans)
    if replay:
        held_replay(stim, sector, tag, spans)
    gr.command(stim, gr.RELEASE, tag)
    stim.add("WQ", 0)


def single_asperities(stim, rng):
    """ASPERITY_SECTORS clean sectors, each with one asperity, and their faults."""
    draws = []
    redrawn = 0
    while len(draws) < ASPERITY_SECTORS:
        sector, skipped = clean_sector(stim, rng)
        redrawn += skipped
        codes = asperity_codes(sector.codes, asperity_start(ASPERITY_BEAT), ASPERITY_CODES)
        draws.append((with_codes(sector, codes), sector_faults(stim, codes)))
    return draws, redrawn


def asperity_pair(stim, rng, offset):
    """A sector whose second asperity starts its span about offset beats after the first span ends.

    The first asperity must record one span by itself, and the gap to the
    second span must keep PAIR_EDGE beats from the merge distance, so that
    the case does not rest on the edge.
    """
    for _ in range(DRAWS):
        sector, _ = clean_sector(stim, rng)
        codes = asperity_codes(sector.codes, asperity_start(PAIR_BEAT), ASPERITY_CODES)
        alone = sector_faults(stim, codes)
        if len(fault_runs(alone.active)) != 1:
            continue
        last = alone.spans[0][1]
        codes = asperity_codes(codes, cm.LANES * (last + offset), PAIR_CODES)
        faults = sector_faults(stim, codes)
        spans = robust_spans(faults, stim.faults, PAIR_EDGE)
        runs = fault_runs(faults.active)
        if spans is None or len(runs) != 2 or runs[0][1] != last:
            continue
        return with_codes(sector, codes), faults, runs[1][0] - 1 - last
    raise cm.ModelError(f"spans_asperity: no pair drawn {offset} beats apart")


def test_spans_asperity(stim, rng):
    """Every one of 40 asperities records one span, and a pair records one or two.

    Each asperity of the specification's model is added to a sector that
    raises no fault by itself. Its fault clears and rises again as the
    asperity decays, and the model must merge every piece into one span at
    the reset FLT_SPAN_MERGE. A pair of asperities whose spans lie farther
    apart than the merge distance records two spans, and a closer pair one.
    The replay judges asperities by the same thresholds, so its status has
    the asperity kind of its own, and the recorded span adds the moved-back
    first beat and the lead ahead of it.
    """
    gr.fault_setup(stim, ASPERITY_BYTES, ta=ASPERITY_TA, alt_ta=ASPERITY_TA)
    draws, redrawn = single_asperities(stim, rng)
    needed = [distance_needed(faults, stim.faults) for _, faults in draws]
    if None in needed or any(len(faults.spans) != 1 for _, faults in draws):
        raise cm.ModelError(f"spans_asperity: FLT_SPAN_MERGE {MERGE} leaves an asperity in "
                            f"more than one span (distances needed {needed})")
    stim.note(f"{ASPERITY_SECTORS} sectors with one asperity of {ASPERITY_CODES:.0f} codes "
              f"({redrawn} clean sectors redrawn): more than one span in "
              f"{sum(n > 8 for n in needed)} with a merge distance of 8 and in "
              f"{sum(n > 32 for n in needed)} with 32, largest distance needed {max(needed)}")
    pieces = [len(fault_runs(faults.active)) for _, faults in draws]
    replayed = max(range(len(draws)), key=lambda k: (needed[k], pieces[k]))
    for index, (sector, faults) in enumerate(draws):
        stim.note(f"asperity {index}: {pieces[index]} runs, distance needed {needed[index]}, "
                  f"span {faults.spans[0][:2]}")
        locked_sector(stim, sector, faults.spans, index == replayed)

    for offset, want in ((MERGE + PAIR_MARGIN, 2), (MERGE - PAIR_MARGIN, 1)):
        sector, faults, gap = asperity_pair(stim, rng, offset)
        if len(faults.spans) != want:
            raise cm.ModelError(f"spans_asperity: a pair {gap} beats apart records "
                                f"{len(faults.spans)} spans")
        stim.note(f"asperities of {ASPERITY_CODES:.0f} and {PAIR_CODES:.0f} codes, the second "
                  f"span starting {gap} beats after the first ends: spans {faults.spans}")
        locked_sector(stim, sector, faults.spans, True)


SPANS_TESTS = {
    "spans_follow_1": test_spans_follow_1,
    "spans_follow_8": test_spans_follow_8,
    "spans_follow_64": test_spans_follow_64,
    "spans_follow_79": test_spans_follow_79,
    "random_spans": test_random_spans,
    "spans_asperity": test_spans_asperity,
}


def register(space):
    """Add the defect span tests to gen_top's table."""
    space["TESTS"].update(SPANS_TESTS)
