import crb_model as cm
import gen_retry as gr

# gen_top's namespace, filled by register()
top_space = {}

SPAN_BYTES = 120
DROP_FIRST = 30  # data beat where the dropout starts
DROP_BEATS = 20
GAP_IDLE = 7  # idle clocks between two sectors at the minimum gap
REPLAY_IDLE = 600


# SECTOR PAIRS
def dropout_pair(stim, rng, start, b_beats):
    """Sector A with a dropout and the first beats of a clean sector B, with their tags."""
    top = gr.top
    data = top.random_data(rng, SPAN_BYTES)
    scale = (start + 8 * DROP_FIRST, start + 8 * (DROP_FIRST + DROP_BEATS), 0.05)
    a_sector = gr.fault_sector(rng, data, scale=scale)
    b_codes = gr.fault_sector(rng, top.random_data(rng, SPAN_BYTES)).codes[:b_beats]
    a_tag = stim.take_tag()
    b_tag = stim.take_tag()
    return a_sector, b_codes, a_tag, b_tag


def play_pair(stim, a_codes, b_codes):
    gr.zero_beats(stim, gr.LEAD)
    gr.emit_beats(stim, a_codes, 1)
    gr.zero_beats(stim, GAP_IDLE)
    gr.emit_beats(stim, b_codes, 1)
    gr.zero_beats(stim, REPLAY_IDLE)


# TESTS
def test_spans_short_next(stim, rng):
    """A short live sector at the minimum gap must not take the spans or the auto-lock of the one before.

    Sector A has one dropout and is captured with auto-retry on. Sector B
    follows at the minimum gap and ends before A's status is posted. A must
    still auto-lock on its dropout, B's capture is then discarded, and the
    replay of A erases and freezes from A's own recorded span, with the lead.
    """
    top = gr.top
    fm = gr.fm
    # Four low beats raise the dropout, so its span starts three beats ahead
    # of the raise and the replay flags from two beats before that.
    # FLT_AUTOLOCK stays at its reset value, so B's sync miss would lock B
    # if B's capture took the buffer.
    gr.fault_setup(stim, SPAN_BYTES, ctrl=gr.CAPTURE_EN | gr.AUTO_RETRY, drop=0x00040010)
    start = 64 + 32
    lead = (stim.alt_span >> 4) & 0xF
    for b_beats in (1, 8, 79):
        stim.note(f"A with a dropout, then B of {b_beats} beats at the minimum gap")
        a_sector, b_codes, a_tag, b_tag = dropout_pair(stim, rng, start, b_beats)
        _, a_faults = gr.expect_faulty(stim, a_sector.codes, a_tag, False)
        a_spans = list(a_faults.spans)
        if len(a_spans) != 1 or not a_spans[0][2] & (1 << fm.DROP):
            raise gr.cm.ModelError("spans_short_next: A must have exactly one dropout span")
        injected = (start + 8 * DROP_FIRST) // 8
        if not injected - 3 <= a_spans[0][0] <= injected:
            raise gr.cm.ModelError("spans_short_next: A's span is not at the injected dropout")
        _, b_faults = gr.expect_faulty(stim, b_codes, b_tag, False)
        if b_faults.kinds:
            raise gr.cm.ModelError("spans_short_next: B must be clean")

        play_pair(stim, a_sector.codes, b_codes)

        stim.note(f"A auto-locks and its replay flags beats {a_spans[0][0] - lead} to {a_spans[0][1]}")
        stim.live_spans = a_spans
        replay, _ = gr.expect_faulty(stim, a_sector.codes, a_tag, True)
        if not replay.frame.erasure.any():
            raise gr.cm.ModelError("spans_short_next: the replay of A erases nothing")
        gr.wait_replays(stim)
        stim.add("WQ", 0)
        stim.read(top.BUF_STATUS, gr.LOCKED | (a_tag << 8) | (1 << gr.cm.BUF_SPAN_COUNT_LSB),
                  gr.BUF_STATE_MASK | gr.BUF_TAG_MASK | gr.cm.BUF_SPAN_COUNT_MASK
                  | gr.cm.BUF_SPAN_OVERFLOW)
        gr.check_faulty(stim)
        gr.command(stim, gr.RELEASE, a_tag)
        gr.buffer_is(stim, gr.HELD, a_tag)

    # With dropout out of FLT_AUTOLOCK, A is not locked, so B takes the
    # buffer once A's status is posted. B must keep its own empty record.
    stim.note("A's dropout does not auto-lock: B waits, then is held with no spans")
    stim.write(cm.FLT_AUTOLOCK, 0x10)
    stim.write(top.CTRL, gr.CAPTURE_EN)
    stim.commit()
    a_sector, b_codes, a_tag, b_tag = dropout_pair(stim, rng, start, 8)
    _, a_faults = gr.expect_faulty(stim, a_sector.codes, a_tag, False)
    b_result, b_faults = gr.expect_faulty(stim, b_codes, b_tag, False)
    if not a_faults.spans or b_faults.kinds or not b_result.frame.miss:
        raise gr.cm.ModelError("spans_short_next: A needs a span, B must be a clean sync miss")
    play_pair(stim, a_sector.codes, b_codes)
    stim.wait_sectors()
    stim.read(top.BUF_STATUS, gr.LOCKED | (b_tag << 8),
              gr.BUF_STATE_MASK | gr.BUF_TAG_MASK | gr.cm.BUF_SPAN_COUNT_MASK
              | gr.cm.BUF_SPAN_OVERFLOW)
    gr.rejected(stim, gr.REPLAY, a_tag, gr.ERR_TAG)
    gr.clear_errors(stim)

    stim.note("the replay of B flags nothing of A's span")
    gr.replay_release(stim, b_codes, b_tag, list(b_faults.spans))
    gr.buffer_is(stim, gr.HELD, b_tag)

    # The idle beats queued for the replay play out before the test ends
    stim.wait(REPLAY_IDLE)


SPANS_RTL_TESTS = {
    "spans_short_next": test_spans_short_next,
}


def register(space):
    """Add the span ownership test to gen_top's table."""
    top_space.update(space)
    space["TESTS"].update(SPANS_RTL_TESTS)
