import dataclasses

import crb_model as cm
import gen_retry as gr
import gen_spans_rtl as gsr


def test_held_lock(stim, rng):
    """Held replays of clean captures with the timing loop closed.

    A held pass runs the live schedule with a move of 0 and judges lock on
    the replayed samples, so the replay of a clean capture whose live pass
    locked is expected to report lock as well, and both deliver the written
    data.
    """
    import gen_loops as gl

    delay = gr.judged_pass_setup(stim, cm.TR_MODE_HELD)
    for phase in (-0.5, 0.25):
        channel = gl.Channel(phase=phase, ppm=200.0, seed=int(rng.integers(1, 1 << 30)))
        data, sector_bits = gr.closed_sector(stim, rng, f"held_lock_{phase:+.2f}", channel,
                                             check_lock=True)
        tag = stim.take_tag()
        stim.note(f"capture at {phase:+.2f} UI, held replay")
        gr.live_closed(stim, data, tag, sector_bits, delay)
        stim.poll(gr.top.SECT_STATUS, tag | gr.top.SECT_LOCKED, 0xFF | gr.cm.SECT_REPLAY | gr.top.SECT_LOCKED)
        stim.add("XWCLR")
        gr.expect_written(stim, data, tag, True, gr.CLEAN)
        gr.command(stim, gr.REPLAY, tag)
        stim.add("WXW 12000", 12000)
        stim.add("XWCHK 0 0 0")
        stim.poll(gr.top.SECT_STATUS, tag | gr.cm.SECT_REPLAY | gr.top.SECT_LOCKED,
                  0xFF | gr.cm.SECT_REPLAY | gr.SECT_RETIMED | gr.top.SECT_LOCKED)
        gr.command(stim, gr.RELEASE, tag)


# WAITING CAPTURE WITH A SPAN OF ITS OWN
WAIT_BYTES = 120
WAIT_A_DROPOUT = (30, 20)  # data beat and length of A's dropout
WAIT_B_DROPOUT = (4, 12)  # the same for B
WAIT_B_BEATS = 40  # B's record comes before A's status, while B waits
WAIT_REPLAY_IDLE = 600


def test_spans_wait_own(stim, rng):
    """A capture that waits for the held sector's status keeps its own span record.

    A and B each have a dropout, and dropouts do not auto-lock. B follows A
    at the minimum gap and ends before A's status is posted, so B's capture
    waits and B's span record arrives while it waits. Once A's status is
    posted, B is held with exactly one span, and its replay erases and
    freezes from B's own span and nothing of A's.
    """
    top = gr.top
    fm = gr.fm
    gr.fault_setup(stim, WAIT_BYTES, drop=0x00040010)
    stim.write(cm.FLT_AUTOLOCK, 0x10)
    stim.commit()
    start = 64 + 32

    def dropout(first, beats):
        return (start + 8 * first, start + 8 * (first + beats), 0.05)

    a_sector = gr.fault_sector(rng, top.random_data(rng, WAIT_BYTES),
                               scale=dropout(*WAIT_A_DROPOUT))
    b_codes = gr.fault_sector(rng, top.random_data(rng, WAIT_BYTES),
                              scale=dropout(*WAIT_B_DROPOUT)).codes[:WAIT_B_BEATS]
    a_tag = stim.take_tag()
    b_tag = stim.take_tag()
    _, a_faults = gr.expect_faulty(stim, a_sector.codes, a_tag, False)
    _, b_faults = gr.expect_faulty(stim, b_codes, b_tag, False)
    b_spans = list(b_faults.spans)
    if len(a_faults.spans) != 1 or len(b_spans) != 1 or not b_spans[0][2] & (1 << fm.DROP):
        raise cm.ModelError("spans_wait_own: A and B must each have one dropout span")
    if b_spans == list(a_faults.spans):
        raise cm.ModelError("spans_wait_own: A's and B's spans must differ")

    stim.note(f"A with a dropout, then B of {WAIT_B_BEATS} beats with its own at the minimum gap")
    gsr.play_pair(stim, a_sector.codes, b_codes)
    stim.wait_sectors()
    stim.read(top.BUF_STATUS, gr.HELD | (b_tag << 8) | (1 << cm.BUF_SPAN_COUNT_LSB),
              gr.BUF_STATE_MASK | gr.BUF_TAG_MASK | cm.BUF_SPAN_COUNT_MASK
              | cm.BUF_SPAN_OVERFLOW)

    stim.note(f"the replay of B flags beats {b_spans[0][0]} to {b_spans[0][1]} and the lead only")
    gr.replay_release(stim, b_codes, b_tag, b_spans)
    gr.buffer_is(stim, gr.HELD, b_tag)
    stim.wait(gsr.REPLAY_IDLE)


# LOCK STATE OF EACH CAPTURE
def test_capture_lock_state(stim, rng):
    """The lock state kept with a capture is that capture's own.

    Sectors alternate between the timing loop open, where tr_lock stays low
    and the capture is held with BUF_STATUS lock lost set, and the loop
    closed, where the sector locks and its capture is held with lock lost
    clear. Each capture replaces the one before, which did not lock.
    """
    import gen_loops as gl

    top = gr.top
    delay = gr.retimed_setup(stim, gr.RETIMED_BYTES)
    stim.write(cm.FLT_LOL, gr.QUIET[cm.FLT_LOL])
    stim.write(cm.TR_PHASE, 0)
    stim.write(cm.TR_FREQ, 0)
    stim.commit()
    stim.write(top.CTRL, gr.CAPTURE_EN)
    for closed in (False, True, False, True):
        stim.write(cm.TR_CTRL, (gl.TR_LOOP_EN | gl.TR_ZPS_EN) if closed else 0)
        stim.commit()
        # The open loop samples at word 0, so its channel has no phase or
        # frequency offset.
        phase, ppm = (0.25, 150.0) if closed else (0.0, 0.0)
        channel = gl.Channel(phase=phase, ppm=ppm, seed=int(rng.integers(1, 1 << 30)))
        data, sector_bits = gr.closed_sector(stim, rng, f"lock_state_{int(closed)}", channel,
                                             check_lock=closed)
        tag = stim.take_tag()
        stim.note(f"timing loop {'closed' if closed else 'open'}: lock lost "
                  f"{'clear' if closed else 'set'} in BUF_STATUS")
        gr.live_closed(stim, data, tag, sector_bits, delay)
        stim.poll(top.SECT_STATUS, tag | (top.SECT_LOCKED if closed else 0),
                  0xFF | cm.SECT_REPLAY | top.SECT_LOCKED)
        stim.read(top.BUF_STATUS, (0 if closed else cm.BUF_LOCK_LOST) | gr.HELD | (tag << 8),
                  cm.BUF_LOCK_LOST | gr.BUF_STATE_MASK | gr.BUF_TAG_MASK)


# HELD CAPTURE AND ITS REPLAY
def held_capture_replay(stim, codes, tag, spans):
    """Play a faulty sector that stays held with its spans, then replay and release it."""
    import gen_spans as gs

    gr.zero_beats(stim, gr.LEAD)
    gr.emit_beats(stim, codes, 1)
    gr.zero_beats(stim, WAIT_REPLAY_IDLE)
    stim.wait_sectors()
    gs.buffer_shows(stim, gr.HELD, tag, spans)
    gr.replay_release(stim, codes, tag, spans)


# SPAN MERGE AT THE EDGE OF THE DISTANCE
EDGE_BYTES = 120
EDGE_DROPOUTS = ((20, 8), (42, 8))  # data beat and length of each dropout


def test_spans_merge_edge(stim, rng):
    """Two dropouts merge exactly when the second run's first beat is within
    FLT_SPAN_MERGE beats of the first span's last beat.

    The model gives the gap G from the first span's last beat to the second
    run's moved-back first beat with no merge. The same sector then runs
    with FLT_SPAN_MERGE at G, which must give one span, and at G - 1, which
    must give two. Each capture is held with its span count, and its replay
    flags from the recorded spans.
    """
    import gen_spans as gs

    top = gr.top
    gr.fault_setup(stim, EDGE_BYTES, drop=gs.DROP_T4)
    stim.write(cm.FLT_AUTOLOCK, 0)
    stim.commit()
    codes = gr.fault_sector(rng, top.random_data(rng, EDGE_BYTES)).codes
    for beat, beats in EDGE_DROPOUTS:
        codes = gs.dropout_codes(codes, gs.DATA_START // cm.LANES + beat, beats)
    stim.faults = dataclasses.replace(stim.faults, flt_span_merge=0)
    apart = gs.sector_faults(stim, codes).spans
    if len(apart) != 2:
        raise cm.ModelError(f"spans_merge_edge: the dropouts give spans {apart} with no merge")
    gap = apart[1][0] - apart[0][1]
    for distance, want in ((gap, 1), (gap - 1, 2)):
        stim.write(cm.FLT_SPAN_MERGE, distance)
        stim.commit()
        stim.faults = dataclasses.replace(stim.faults, flt_span_merge=distance)
        tag = stim.take_tag()
        _, faults = gr.expect_faulty(stim, codes, tag, False)
        spans = list(faults.spans)
        if len(spans) != want:
            raise cm.ModelError(f"spans_merge_edge: FLT_SPAN_MERGE {distance} gives spans {spans}")
        stim.note(f"FLT_SPAN_MERGE {distance}, {gap} beats from the first span to the second run: "
                  f"{want} span{'s' if want > 1 else ''}")
        held_capture_replay(stim, codes, tag, spans)
    stim.wait(WAIT_REPLAY_IDLE)


# SPAN MERGE OF UNLIKE KINDS
KINDS_BYTES = 120
KINDS_DROPOUT = (20, 8)  # data beat and length of the first dropout
KINDS_GAP = 12  # data beats from the end of the first dropout to the second run
KINDS_SECOND = 16  # beats of the second run


def test_spans_merge_kinds(stim, rng):
    """A run within the merge distance of a span joins it only when it shares a kind.

    At the reset FLT_SPAN_MERGE, a dropout followed a few beats later by a
    saturation run records two spans, and the same dropout followed by a
    second dropout at the same place records one. Each capture is held with
    its span count, and its replay flags from the recorded spans.
    """
    import gen_spans as gs

    top = gr.top
    fm = gr.fm
    gr.fault_setup(stim, KINDS_BYTES, sat=gs.SAT_WINDOW, drop=gs.DROP_T4)
    stim.write(cm.FLT_AUTOLOCK, 0)
    stim.commit()
    data_beat = gs.DATA_START // cm.LANES
    first, beats = KINDS_DROPOUT
    second = data_beat + first + beats + KINDS_GAP
    for kind, want in ((fm.SAT, 2), (fm.DROP, 1)):
        scale = None
        if kind == fm.SAT:
            scale = (cm.LANES * second, cm.LANES * (second + KINDS_SECOND), 1.6)
        codes = gr.fault_sector(rng, top.random_data(rng, KINDS_BYTES), scale=scale).codes
        codes = gs.dropout_codes(codes, data_beat + first, beats)
        if kind == fm.DROP:
            codes = gs.dropout_codes(codes, second, KINDS_SECOND)
        faults = gs.sector_faults(stim, codes)
        spans = gs.robust_spans(faults, stim.faults, gs.PAIR_EDGE)
        kinds = [span[2] for span in faults.spans]
        if spans is None or len(spans) != want or len(gs.fault_runs(faults.active)) != 2:
            raise cm.ModelError(f"spans_merge_kinds: runs give spans {faults.spans}")
        if kind == fm.SAT and kinds != [1 << fm.DROP, 1 << fm.SAT]:
            raise cm.ModelError(f"spans_merge_kinds: the spans have kinds {kinds}")
        tag = stim.take_tag()
        gr.expect_faulty(stim, codes, tag, False)
        stim.note(f"a dropout, then a {'saturation' if kind == fm.SAT else 'dropout'} run "
                  f"{KINDS_GAP} beats later: {want} span{'s' if want > 1 else ''}")
        held_capture_replay(stim, codes, tag, spans)
    stim.wait(WAIT_REPLAY_IDLE)


MUTANT_TESTS = {
    "held_lock": test_held_lock,
    "spans_wait_own": test_spans_wait_own,
    "capture_lock_state": test_capture_lock_state,
    "spans_merge_edge": test_spans_merge_edge,
    "spans_merge_kinds": test_spans_merge_kinds,
}


def register(space):
    """Add the tests written for surviving mutants to gen_top's table."""
    space["TESTS"].update(MUTANT_TESTS)
