import crb_model as cm
import gen_retry as gr
import gen_tail as gtail
import gen_turnover as gturn

SECTOR_BYTES = 6
PATTERN = ~gtail.MARK & 0xFFFFFFFF
TAILS = (31, 20)
MODES = (cm.TR_MODE_HELD, cm.TR_MODE_RETIMED)
SHORT_BEATS = (1, 2, 3)
OFFSETS = range(3, 44)  # access phase of the LOCK or REPLAY, in clocks after B's c0
# A command whose access phase is in c0 + k of B acts in c0 + k + 1, while B's beat
# k + 3 enters the front end, and B's beat 0 follows A's last beat after the gate-low beats.
DISCARD_BEAT = gturn.MIN_GAP_LOW + 3
COMMAND_LEAD = 3  # access phase in c0 + k - 3 acts with beat k
ACCEPT_BEFORE = 3  # beats of the fill before it reaches A's first word
REJECT_AFTER = 8  # beats of the fill after it reaches A's first word
FILL_AFTER = 20  # fill beats past the probe
STATUS_MASK = (0xFF | cm.SECT_REPLAY | cm.SECT_RETIMED | cm.SECT_ABORT | gr.top.SECT_SYNC_FOUND
               | gr.top.SECT_SYNC_MISS | gr.top.SECT_SHORT | gr.top.SECT_LATE)


def next_word(held, tail, short_beats, offset):
    """First word of the next capture, counted from A's first word, after B is discarded."""
    held_end = held + tail - 1
    short_end = held + gturn.MIN_GAP_LOW + short_beats + tail - 1
    if offset is None:
        return held_end // gturn.WORD_BEATS + 1
    discard = held + offset + DISCARD_BEAT
    if discard <= held_end:
        last = held_end // gturn.WORD_BEATS
    elif discard > short_end:
        last = short_end // gturn.WORD_BEATS
    elif discard // gturn.WORD_BEATS == held_end // gturn.WORD_BEATS:
        last = held_end // gturn.WORD_BEATS
    else:
        last = discard // gturn.WORD_BEATS - 1
    return last + 1


def sweep_settings(stim, tail, mode):
    stim.reset()
    stim.cmd_errors = 0
    stim.replays = 0
    gr.retimed_setup(stim, SECTOR_BYTES)
    stim.write(cm.ALT_TR_MODE, mode)
    stim.write(gr.FLT_LOL, 0xFFFFFFFF)
    stim.write(gr.FLT_AUTOLOCK, 0)
    stim.write(cm.ALT_SPAN, 0)
    stim.write(gr.top.SYNC_CTRL, cm.reset_value("SYNC_CTRL"))
    stim.write(gr.top.CTRL, gr.CAPTURE_EN)
    stim.commit()
    gtail.set_tail(stim, tail)
    gtail.live_settings(stim, PATTERN)


def live_status(stim, result):
    stim.count(result)
    return stim.last_status[0]


def fill_probe(stim, rises, word, held_tag, accept, filler):
    """A capture from slot 0 of word, probed by a LOCK of A just before or after its reach."""
    reach = gturn.WORD_BEATS * (gturn.BUFFER_WORDS - word)
    probe = reach - ACCEPT_BEFORE if accept else reach + REJECT_AFTER
    fill_tag = stim.take_tag()
    stim.note(f"capture of {probe + FILL_AFTER} beats from word {word}, reach at its beat {reach}, "
              f"LOCK of A with its beat {probe}")
    stim.add(f"I {gr.LEAD:x}", gr.LEAD)
    # One beat of the 2T pattern past A's written bits, repeated, so the fill finds no mark.
    gr.emit_beats(stim, [filler] * (probe + FILL_AFTER), 1)
    stim.add(f"I {gturn.IDLE:x}", gturn.IDLE)
    rises += 1
    stim.add(f"WAT {rises} {probe - COMMAND_LEAD}", 0)
    gr.command(stim, gr.LOCK, held_tag)
    if accept:
        stim.read(gr.top.BUF_ERR, 0)
        gturn.buffer_is(stim, gturn.LOCKED, held_tag)
    else:
        stim.read(gr.top.BUF_ERR, gr.ERR_TAG)
        stim.read(gr.top.CNT_CMD_ERR, 1)
    stim.poll(gr.top.SECT_STATUS, fill_tag | gr.top.SECT_SYNC_MISS, 0xFF | gr.top.SECT_SYNC_MISS
              | gr.top.SECT_SYNC_FOUND | cm.SECT_REPLAY, 8000)
    if accept:
        stim.read(gr.top.BUF_ERR, 0)
        gturn.buffer_is(stim, gturn.LOCKED, held_tag)
    else:
        gturn.buffer_is(stim, gturn.HELD, fill_tag)
    stim.wait(gturn.IDLE)
    return rises


def held_sector(stim, rng, name):
    data, sector, codes = gtail.track(rng, name, SECTOR_BYTES, 0.0, pattern=PATTERN, phase=0.0)
    held = sector.beats
    result = gr.model_pass(codes[:held], stim.next_tag, stim.active, replay=False)
    gr.check_frame(result.frame, data, name)
    return data, held, codes, result


def sweep_control(stim, rng, rises, tail, accept):
    """A alone with its whole tail, then the probe, to check the reach timing the cases rely on."""
    sweep_settings(stim, tail, cm.TR_MODE_HELD)
    data, held, codes, result = held_sector(stim, rng, f"control{tail}")
    held_tag = stim.take_tag()
    stim.note(f"A of {held} beats alone, tail {tail}")
    gr.expect_beats(stim, result.frame, held_tag, False)
    status = live_status(stim, result)
    stim.add(f"I {gr.LEAD:x}", gr.LEAD)
    gtail.play_track(stim, codes, held, gtail.TRACK_AFTER)
    stim.add(f"I {gturn.IDLE:x}", gturn.IDLE)
    rises += 1
    stim.add("WD 1000", 200)
    stim.poll(gr.top.SECT_STATUS, status, STATUS_MASK)
    gturn.buffer_is(stim, gturn.HELD, held_tag)
    word = next_word(held, tail, 0, None)
    return fill_probe(stim, rises, word, held_tag, accept, codes[-1])


def sweep_case(stim, rng, rises, tail, mode, short_beats, offset):
    """B inside A's tail, discarded by a LOCK or REPLAY of A, then A's pass and the reach."""
    sweep_settings(stim, tail, mode)
    op = gr.REPLAY if (offset + short_beats) % 2 else gr.LOCK
    accept = (offset + short_beats + mode) % 2 == 0
    name = f"t{tail}m{mode}b{short_beats}o{offset}"
    data, held, codes, result = held_sector(stim, rng, name)
    held_tag = stim.take_tag()
    short_tag = stim.take_tag()
    short_start = held + gturn.MIN_GAP_LOW
    short = gr.model_pass(codes[short_start : short_start + short_beats], short_tag, stim.active,
                          replay=False)
    if len(short.frame.first):
        raise cm.ModelError(f"{name}: the model delivers bytes from B")
    stim.note(f"{name}: A of {held} beats, B of {short_beats} at the minimum gap, "
              f"{'REPLAY' if op == gr.REPLAY else 'LOCK'} of A at c0 + {offset} of B, "
              f"{'retimed' if mode else 'held'} pass, tail {tail}")

    # Expected beats of both live sectors and of A's pass
    gr.expect_beats(stim, result.frame, held_tag, False)
    live_status(stim, result)
    short_status = live_status(stim, short)
    if mode == cm.TR_MODE_RETIMED:
        stim.add("XWCLR")
        gr.expect_written(stim, data, held_tag, True, [0] * SECTOR_BYTES)
    else:
        gtail.expect_live(stim, data, held_tag, replay=True)

    # Live sectors and the discard
    stim.add(f"I {gr.LEAD:x}", gr.LEAD)
    gtail.play_track(stim, codes, held, gturn.MIN_GAP_LOW)
    gtail.play_track(stim, codes[short_start:], short_beats,
                     gtail.TRACK_AFTER - gturn.MIN_GAP_LOW - short_beats)
    stim.add(f"I {gturn.IDLE:x}", gturn.IDLE)
    rises += 2
    stim.add(f"WAT {rises} {offset}", 0)
    gr.command(stim, op, held_tag)
    stim.read(gr.top.BUF_ERR, 0)
    gturn.buffer_is(stim, gturn.LOCKED, held_tag, pending=op == gr.REPLAY)
    if mode == cm.TR_MODE_RETIMED:
        gtail.replay_settings(stim, PATTERN)
    stim.poll(gr.top.SECT_STATUS, short_status, STATUS_MASK, 1000)
    stim.read(gr.top.BUF_ERR, 0)
    if op == gr.LOCK:
        gturn.buffer_is(stim, gturn.LOCKED, held_tag)
        gr.command(stim, gr.REPLAY, held_tag)
        stim.read(gr.top.BUF_ERR, 0)

    # A's pass
    done = held_tag | cm.SECT_REPLAY | gr.top.SECT_SYNC_FOUND
    if mode == cm.TR_MODE_RETIMED:
        done |= cm.SECT_RETIMED
        stim.add("WXW 4000", 1000)
        stim.add("XWCHK 0 0 0")
    else:
        stim.add("WD 4000", 1000)
    stim.poll(gr.top.SECT_STATUS, done, STATUS_MASK, 2000)
    stim.read(gr.top.SECT_BYTES, SECTOR_BYTES)
    stim.read(gr.top.CNT_REPLAY, 1)
    stim.read(gr.top.CNT_SECTORS, 3)
    stim.read(gr.top.BUF_ERR, 0)
    gturn.buffer_is(stim, gturn.LOCKED, held_tag)
    gr.command(stim, gr.RELEASE, held_tag)
    gturn.buffer_is(stim, gturn.HELD, held_tag)
    if mode == cm.TR_MODE_RETIMED:
        gtail.live_settings(stim, PATTERN)

    word = next_word(held, tail, short_beats, offset)
    return fill_probe(stim, rises, word, held_tag, accept, codes[-1])


def test_tail_discard_sweep(stim, rng):
    """Discards of a short capture waiting in the held sector's tail, swept over the command clock.

    Sector A of 6 bytes is captured from slot 0 of an empty buffer, and B of
    1 to 3 beats follows at the minimum gap, is captured from inside A's
    tail and waits for A's status. A LOCK or REPLAY of A then discards B at
    c0 + 3 to c0 + 43 of B, before, across and after the end of A's tail and
    of B's own. A's held or retimed pass must deliver every byte, and the
    next capture must start at the word after the last one written, which
    a LOCK of A just before or just after the reach of a later capture
    shows. Two cases of A alone per tail check that probe first.
    """
    rises = 0
    for tail in TAILS:
        for accept in (True, False):
            rises = sweep_control(stim, rng, rises, tail, accept)
    for tail in TAILS:
        for mode in MODES:
            for short_beats in SHORT_BEATS:
                for offset in OFFSETS:
                    rises = sweep_case(stim, rng, rises, tail, mode, short_beats, offset)


TESTS = {
    "tail_discard_sweep": test_tail_discard_sweep,
}


def register(space):
    """Add the tail discard sweep to gen_top's table."""
    space["TESTS"].update(TESTS)
