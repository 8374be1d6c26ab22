import crb_model as cm
import gen_loops as gl
import gen_retry as gr

SLIP_BYTES = 4864  # the longest sector
SLIP_PREAMBLE = 1024  # the longest preamble, so the capture comes close to 5,120 beats
SLIP_PAD = 24 + 88  # the live pad and 11 beats more
SHORT_PAD_BYTES = 2048
LIVE_PAD = 24
LIVE_LIMIT = 33554  # live integrator limit, 500 ppm
MARK = 0xDDE14975
NEXT_PPM = -300.0  # inside the live loop's range, so both sectors decode live
NEXT_IDLE = 7  # idle beats between two sectors at the minimum gap
START_SLOT = 3  # slot in which the second sector starts inside the first one's tail
WORD_BEATS = 5  # beats in a replay buffer word
BUFFER_BEATS = 5120  # beats the replay buffer holds


def slip_case(stim, rng, delay, ppm, live_freq, count=SLIP_BYTES, pad=SLIP_PAD):
    """One capture with the live word turning against the disk, then its retimed replay.

    The live loop is off and the word turns at live_freq, so the buffered
    samples drift against the symbols by the disk offset minus the live
    frequency, the largest net slip the two limits allow. Written symbols
    that the slip leaves past the gate reach the capture's tail, because the
    track goes on under the head (play_closed). The live pass looks for
    the inverted mark and misses it, so it delivers nothing. The replay runs
    with the loop on and the right mark and must deliver every written byte
    with no erasure.
    """
    name = f"slip_{int(ppm):+d}"
    data = gr.top.random_data(rng, count)
    channel = gl.Channel(phase=0.25, ppm=ppm, seed=int(rng.integers(1, 1 << 30)))
    sector = gl.loop_sector(rng, name, data, channel, preamble=SLIP_PREAMBLE, pad=pad)
    tag = stim.take_tag()
    stim.note(f"{name}: disk {ppm:+.0f} ppm, live word at {live_freq:+d}, {sector.beats} beats, "
              f"pad {pad}")

    # Live pass
    stim.write(cm.TR_CTRL, gl.TR_ZPS_EN)
    stim.write(cm.TR_FREQ, live_freq & 0xFFFFF)
    stim.write(gr.top.SYNC_PATTERN, ~MARK & 0xFFFFFFFF)
    stim.commit()
    gr.play_closed(stim, sector, delay)
    stim.poll(gr.top.SECT_STATUS, tag | gr.top.SECT_SYNC_MISS,
              0xFF | gr.top.SECT_SYNC_MISS | cm.SECT_REPLAY, timeout=8000)
    gr.buffer_is(stim, gr.HELD, tag)

    # Retimed replay
    stim.write(cm.TR_CTRL, gl.TR_LOOP_EN | gl.TR_ZPS_EN)
    stim.write(cm.TR_FREQ, 0)
    stim.write(gr.top.SYNC_PATTERN, MARK)
    stim.commit()
    retimed_replay(stim, data, tag)


def next_pair(stim, rng, name, pad_first):
    """Two live sectors at the minimum gap, both expected live with no erasure.

    The live loop runs with the right mark, so both decode. The second
    sector enters 8 clocks after the first one's last beat, inside the
    first one's capture tail.
    """
    sectors = []
    for index, pad in enumerate((pad_first, LIVE_PAD)):
        data = gr.top.random_data(rng, SHORT_PAD_BYTES)
        channel = gl.Channel(phase=0.25, ppm=NEXT_PPM, seed=int(rng.integers(1, 1 << 30)))
        sector = gl.loop_sector(rng, f"{name}_{index}", data, channel, preamble=SLIP_PREAMBLE, pad=pad)
        tag = stim.take_tag()
        sectors.append((data, sector, tag))
    stim.write(gl.TR_CTRL, gl.TR_LOOP_EN | gl.TR_ZPS_EN)
    stim.write(gl.TR_FREQ, 0)
    stim.write(gr.top.SYNC_PATTERN, MARK)
    stim.commit()
    stim.add("XWCLR")
    for data, _, tag in sectors:
        gr.expect_written(stim, data, tag, False, [0] * len(data))
    return sectors


def play_pair(stim, sectors, delay):
    """Both sectors with NEXT_IDLE idle beats between them."""
    stim.add(f"I {gr.LEAD:x}", gr.LEAD)
    first = sectors[0][1]
    first.channel.run_on = NEXT_IDLE
    gl.emit_sector(stim, first, delay)
    stim.add(f"I {NEXT_IDLE:x}", NEXT_IDLE)
    second = sectors[1][1]
    second.channel.run_on = gr.CLOSED_IDLE
    gl.emit_sector(stim, second, delay)
    stim.add(f"I {gr.CLOSED_IDLE:x}", gr.CLOSED_IDLE)


def retimed_replay(stim, data, tag):
    """A retimed replay of the held sector that must deliver every written byte."""
    stim.add("XWCLR")
    gr.expect_written(stim, data, tag, True, [0] * len(data))
    gr.command(stim, gr.REPLAY, tag)
    stim.add("WXW 20000", 20000)
    stim.add("XWCHK 0 0 0")
    done = tag | cm.SECT_REPLAY | gr.SECT_RETIMED | gr.top.SECT_SYNC_FOUND
    stim.poll(gr.top.SECT_STATUS, done,
              0xFF | cm.SECT_REPLAY | gr.SECT_RETIMED | gr.top.SECT_SYNC_FOUND | cm.SECT_ABORT)
    stim.wait(200)


def next_case(stim, rng, delay):
    """A captured sector followed at the minimum gap by the next, then its retimed replay.

    The first sector is locked while it is captured, so the second, whose
    first beats fill the first one's tail, runs live only. Both decode live,
    and the replay of the first delivers every byte.
    """
    sectors = next_pair(stim, rng, "tail_lock", LIVE_PAD)
    (data, sector, tag), (_, second, _) = sectors
    stim.note(f"tail_lock: {sector.beats} and {second.beats} beats at the minimum gap, disk {NEXT_PPM:+.0f} ppm")
    play_pair(stim, sectors, delay)
    stim.wait(200)
    gr.command(stim, gr.LOCK, tag)
    stim.add("WXW 16000", 16000)
    stim.add("XWCHK 0 0 0")
    gr.buffer_is(stim, gr.LOCKED, tag)
    retimed_replay(stim, data, tag)


def slip_setup(stim, count):
    delay = gr.retimed_setup(stim, count)
    stim.write(cm.ALT_TR_MODE, cm.TR_MODE_RETIMED)
    stim.write(cm.FLT_LOL, gr.QUIET[cm.FLT_LOL])
    stim.write(cm.FLT_AUTOLOCK, 0)
    stim.write(cm.ALT_SPAN, 0)
    stim.write(gr.top.CTRL, gr.CAPTURE_EN | gr.AUTO_RELEASE)
    stim.commit()
    return delay


def test_retimed_slip_limit(stim, rng):
    """Retimed replays of the longest sector at the retimed limit, -1,000 and +1,000 ppm.

    Each live word turns at the live limit the same way as the disk, which
    is where the live loop would not go, so the replay slips by about
    1,500 ppm of its samples, forward and then backward. The capture keeps
    the pad that a retimed pass needs. The bound checker of the
    interpolator flags a raw beat used before it was taken.
    """
    delay = slip_setup(stim, SLIP_BYTES)
    slip_case(stim, rng, delay, -1000.0, -LIVE_LIMIT)
    slip_case(stim, rng, delay, 1000.0, LIVE_LIMIT)
    stim.add("XLIVE 2")


def test_retimed_slip_short_pad(stim, rng):
    """Retimed replays of captures with only the live pad, at -1,000 and +1,000 ppm.

    At -1,000 ppm the pass slips forward and the last written symbols lie
    past the gate. The pass reaches them through the capture's tail. At
    +1,000 ppm it slips back and leaves the tail unread. Both must deliver
    every byte as a live pass at the disk's own rate would.
    """
    delay = slip_setup(stim, SHORT_PAD_BYTES)
    slip_case(stim, rng, delay, -1000.0, -LIVE_LIMIT, SHORT_PAD_BYTES, LIVE_PAD)
    slip_case(stim, rng, delay, 1000.0, LIVE_LIMIT, SHORT_PAD_BYTES, LIVE_PAD)
    stim.add("XLIVE 2")


def test_retimed_tail_next(stim, rng):
    """A captured sector followed at the minimum gap by the next one."""
    delay = slip_setup(stim, SHORT_PAD_BYTES)
    next_case(stim, rng, delay)
    stim.add("XLIVE 1")


def test_retimed_tail_start(stim, rng):
    """A sector that starts inside the tail of the sector before, replayed retimed and held.

    The first sector stays unlocked, so the second is captured from the slot
    that the first one's tail has reached and replaces it once the first
    one's status is posted. Both passes of the second deliver every byte.
    """
    delay = slip_setup(stim, SHORT_PAD_BYTES)
    pad = LIVE_PAD
    for _ in range(WORD_BEATS):
        probe = gl.loop_sector(rng, "probe", [0] * SHORT_PAD_BYTES, gl.Channel(), preamble=SLIP_PREAMBLE,
                              pad=pad)
        if (probe.beats + NEXT_IDLE + 1) % WORD_BEATS == START_SLOT:
            break
        pad += cm.LANES
    sectors = next_pair(stim, rng, "tail_start", pad)
    (_, first, _), (data, sector, tag) = sectors
    stim.note(f"tail_start: {first.beats} and {sector.beats} beats at the minimum gap, the second from slot "
              f"{(first.beats + NEXT_IDLE + 1) % WORD_BEATS}")
    play_pair(stim, sectors, delay)
    stim.add("WXW 16000", 16000)
    stim.add("XWCHK 0 0 0")
    stim.wait(300)
    gr.buffer_is(stim, gr.HELD, tag)
    retimed_replay(stim, data, tag)
    stim.write(cm.ALT_TR_MODE, cm.TR_MODE_HELD)
    stim.commit()
    stim.add("XWCLR")
    gr.expect_written(stim, data, tag, True, [0] * len(data))
    gr.command(stim, gr.REPLAY, tag)
    stim.add("WXW 16000", 16000)
    stim.add("XWCHK 0 0 0")
    stim.poll(gr.top.SECT_STATUS, tag | cm.SECT_REPLAY | gr.top.SECT_SYNC_FOUND,
              0xFF | cm.SECT_REPLAY | gr.SECT_RETIMED | gr.top.SECT_SYNC_FOUND | cm.SECT_ABORT)
    stim.wait(200)
    stim.add("XLIVE 2")


def test_retimed_tail_buffer_end(stim, rng):
    """Captures that end at the end of the buffer, replayed retimed.

    A sector of 5,117 beats gets a 3-beat tail and its pass still has all
    its beats. A sector of 5,120 beats gets no tail, so its pass ends one
    beat early, inside the pad. Both deliver every byte.
    """
    delay = slip_setup(stim, SLIP_BYTES)
    stim.write(gl.TR_CTRL, gl.TR_LOOP_EN | gl.TR_ZPS_EN)
    stim.write(gl.TR_FREQ, 0)
    stim.write(gr.top.SYNC_PATTERN, MARK)
    stim.commit()
    fixed = SLIP_PREAMBLE + len(f"{MARK:b}") + cm.LANES * SLIP_BYTES
    for beats in (BUFFER_BEATS - 3, BUFFER_BEATS):
        data = gr.top.random_data(rng, SLIP_BYTES)
        channel = gl.Channel(phase=0.25, ppm=NEXT_PPM, seed=int(rng.integers(1, 1 << 30)))
        sector = gl.loop_sector(rng, f"end_{beats}", data, channel, preamble=SLIP_PREAMBLE,
                                pad=cm.LANES * beats - fixed)
        tag = stim.take_tag()
        stim.note(f"end_{beats}: {sector.beats} beats, disk {NEXT_PPM:+.0f} ppm")
        stim.add("XWCLR")
        gr.expect_written(stim, data, tag, False, [0] * len(data))
        gr.play_closed(stim, sector, delay)
        stim.add("WXW 20000", 20000)
        stim.add("XWCHK 0 0 0")
        stim.wait(300)
        gr.buffer_is(stim, gr.HELD, tag)
        retimed_replay(stim, data, tag)
    stim.add("XLIVE 2")


TESTS = {
    "retimed_slip_limit": test_retimed_slip_limit,
    "retimed_slip_short_pad": test_retimed_slip_short_pad,
    "retimed_tail_next": test_retimed_tail_next,
    "retimed_tail_start": test_retimed_tail_start,
    "retimed_tail_buffer_end": test_retimed_tail_buffer_end,
}


def register(space):
    """Add the slip tests to gen_top's table."""
    space["TESTS"].update(TESTS)
