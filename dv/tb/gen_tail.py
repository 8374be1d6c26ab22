import numpy as np

import crb_model as cm
import head_channel as hc
import gen_loops as gl
import gen_retry as gr

CAPT_TAIL = 0x1E8
TAIL_RESET = 12  # beats
TAIL_MAX = 31
BUFFER_BEATS = 5120
WORD_BEATS = 5  # beats of a buffer word
LATE_SLOT = 4  # slot of a word in which a capture starts inside the tail before it
MIN_GAP_LOW = 7  # gate-low beats between two sectors at the minimum gap
LIVE_PAD = 24  # symbols, the pad a live pass needs
FULL_PAD = 24 + 88  # the live pad and the 82 symbols a retimed pass needs without a tail
PREAMBLE = gl.LOCK_PREAMBLE
MARK = 0xDDE14975
HELD_SNR_DB = 10.0  # low enough that the live pass has bit errors to repeat
DISK_PPM = 1000.0
BUFFER_DISK_PPM = -390.625  # 16 samples of forward slip over 5,120 beats
EQ_DELAY = 3  # symbols from an equalized sample back to its decided bit
TRACK_AFTER = 40  # beats of track driven after the read gate falls, more than the longest tail
PASS_END = 20  # samples a retimed beat must leave before the end of the captured samples
END_SLACK = 3  # samples of net slip either side of the estimate, so the last beat is known


# HELPERS
def set_tail(stim, beats):
    stim.write(CAPT_TAIL, beats)
    stim.commit()
    stim.read(CAPT_TAIL, beats, 0x1F)


def data_bytes(beats, pad=LIVE_PAD, preamble=PREAMBLE):
    """Data bytes of a sector of exactly this many beats."""
    count = (cm.LANES * beats - preamble - 32 - pad) // cm.LANES
    if preamble + 32 + cm.LANES * count + pad != cm.LANES * beats:
        raise cm.ModelError(f"no sector of {beats} beats with a {pad}-symbol pad")
    return count


def data_bytes_beats(count, pad=LIVE_PAD, preamble=PREAMBLE):
    """Beats of a sector of count data bytes."""
    return -(-(preamble + 32 + cm.LANES * count + pad) // cm.LANES)


def net_slip(beats, disk_ppm):
    """Net forward slip in samples at the end of a retimed pass of a track at disk_ppm.

    The live word holds, so the captured samples drift against the written
    symbols by the disk offset alone. Negative disk_ppm samples the written
    symbols faster.
    """
    return -disk_ppm * 1e-6 * cm.LANES * beats


def short_end(beats, looked, slip, preamble=PREAMBLE):
    """Data bits of a retimed pass that runs out of captured samples.

    The pass has captured beats plus looked beats of tail to read. Its last
    beat is the first m with 8m + D + 20 >= 8(beats + looked), and its bits
    end EQ_DELAY symbols before its last sample. The estimate of D must lie
    END_SLACK samples inside one step of that rule, so the beat count is
    known, and the sampling offset of the pass leaves the end within one
    symbol either way.
    """
    reach = PASS_END + slip
    step = int(np.floor(reach / cm.LANES))
    if int(np.floor((reach - END_SLACK) / cm.LANES)) != step or \
            int(np.floor((reach + END_SLACK) / cm.LANES)) != step:
        raise cm.ModelError(f"net slip {slip:.1f} lies too near a step of the pass length")
    out_beats = beats + looked + 1 - step
    end = cm.LANES * out_beats - EQ_DELAY - (preamble + 32)
    return end - 1, end + 1


def expect_cut(stim, data, tag, low, high):
    """Written bytes up to a pass that ends between data bits low and high.

    The byte holding the end comes last and may carry erasures on its lanes
    from low on. Both ends must fall in the same byte.
    """
    last = low // cm.LANES
    if high // cm.LANES != last or low % cm.LANES == 0:
        raise cm.ModelError("the end of the pass is not inside one byte")
    for k in range(last + 1):
        flags = int(k == 0) | int(k == last) << 1 | 1 << 2
        mask = (0xFF << (low % cm.LANES)) & 0xFF if k == last else 0
        stim.add(f"XW {int(data[k]):02x} {mask:02x} {flags:x} {tag:02x}")
    return last + 1


def slip_settings(stim, count, tail):
    """Retimed replays with the loops of the slip tests and the given tail."""
    gr.retimed_setup(stim, count)
    stim.write(cm.ALT_TR_MODE, cm.TR_MODE_RETIMED)
    stim.write(gr.FLT_LOL, 0xFFFFFFFF)
    stim.write(gr.FLT_AUTOLOCK, 0)
    stim.write(cm.ALT_SPAN, 0)
    stim.write(gr.top.SYNC_CTRL, cm.reset_value("SYNC_CTRL"))
    stim.write(gr.top.CTRL, gr.CAPTURE_EN | gr.AUTO_RELEASE)
    stim.commit()
    set_tail(stim, tail)


def live_settings(stim, pattern=~MARK):
    """Live loop and zero-phase start off with the word held at 0, and the given mark."""
    stim.write(gl.TR_CTRL, 0)
    stim.write(gl.TR_PHASE, 0)
    stim.write(gl.TR_FREQ, 0)
    stim.write(gr.top.SYNC_PATTERN, pattern & 0xFFFFFFFF)
    stim.commit()


def replay_settings(stim, pattern=MARK):
    stim.write(gl.TR_CTRL, gl.TR_LOOP_EN | gl.TR_ZPS_EN)
    stim.write(gl.TR_FREQ, 0)
    stim.write(gr.top.SYNC_PATTERN, pattern & 0xFFFFFFFF)
    stim.commit()


def expect_live(stim, data, tag, replay=False):
    """The written bytes as the decoder beats of a sector that decodes exactly."""
    for k, byte in enumerate(data):
        flags = int(k == 0) | int(k == len(data) - 1) << 1 | int(replay) << 2
        stim.add(f"E {int(byte):02x} 00 {flags:x} {tag:02x}")


def track(rng, name, count, disk_ppm, pad=LIVE_PAD, pattern=MARK, phase=0.25):
    """A written sector and the ADC codes of its track, past its end by TRACK_AFTER beats.

    The codes come from the head model's replica at a held word. Past the
    written bits the track carries the 2T pattern, as the head model's
    medium does.
    """
    data = gr.top.random_data(rng, count)
    channel = gl.Channel(phase=phase, ppm=disk_ppm, seed=int(rng.integers(1, 1 << 30)))
    sector = gl.loop_sector(rng, name, data, channel, pad=pad, pattern=pattern)
    return data, sector, track_codes(sector, sector.beats + TRACK_AFTER)


def track_codes(sector, beats):
    """The replica's codes of a clean Lorentzian channel, with the sum taken over all samples at once.

    The terms are added in the replica's order and its noise sequence is
    drawn, so the codes are the same, in a fraction of the time.
    """
    head = gl.replica(sector)
    if head.taps or head.events or head.corner or head.offset:
        raise cm.ModelError("track_codes: only a clean Lorentzian channel is vectorized")
    count = cm.LANES * beats
    n = np.arange(count, dtype=np.float64)
    t = head.phase + n * (1.0 + head.ppm * 1.0e-6)
    center = np.floor(t).astype(np.int64)
    written = np.asarray(head.bits, dtype=np.int64)

    def symbol(k):
        inside = (k >= 0) & (k < len(written))
        value = np.where(inside, written[np.clip(k, 0, len(written) - 1)], (k % 4) < 2)
        return np.where(value != 0, 1.0, -1.0)

    total = np.zeros(count)
    for offset in range(-hc.REACH, hc.REACH + 1):
        k = center + offset
        u = 2.0 * (t - k + 0.5) / head.pw50
        total += 0.5 * (symbol(k) - symbol(k - 1)) / (1.0 + u * u)
    value = head.amplitude * head.gain * 1.0 * total
    if head.noise != 0.0:
        value = value + head.noise * np.array([head.gaussian() for _ in range(count)])
    codes = np.clip(np.floor(value + 0.5), hc.ADC_MIN, hc.ADC_MAX).astype(np.int64)
    return codes.reshape(beats, cm.LANES)


def play_track(stim, codes, high, low):
    """Drive high beats of the track with the read gate high, then low more with it low."""
    for beat in range(high + low):
        word = 0
        for lane in range(cm.LANES):
            word |= (int(codes[beat, lane]) & 0x3F) << (6 * lane)
        stim.add(f"B {int(beat < high)} {word:012x}", 1)


def play_second(stim, first_codes, first_beats, codes, beats, tag, timeout, clocks):
    """Two tracks at the minimum gap, then the second sector's live status."""
    stim.add(f"I {gr.LEAD:x}", gr.LEAD)
    play_track(stim, first_codes, first_beats, MIN_GAP_LOW)
    play_track(stim, codes, beats, TRACK_AFTER)
    stim.add("I 28", 40)
    stim.add(f"WD {timeout:x}", clocks)
    stim.poll(gr.top.SECT_STATUS, tag | gr.top.SECT_SYNC_FOUND,
              0xFF | gr.top.SECT_SYNC_FOUND | gr.top.SECT_SYNC_MISS | gr.top.SECT_SHORT
              | gr.top.SECT_LATE | cm.SECT_REPLAY)
    stim.wait(100)


def held_replay(stim, data, tag, timeout, clocks):
    """A held replay that delivers the written bytes and repeats its live front-end beats."""
    expect_live(stim, data, tag, replay=True)
    gr.command(stim, gr.REPLAY, tag)
    stim.add(f"WD {timeout:x}", clocks)
    stim.poll(gr.top.SECT_STATUS, tag | cm.SECT_REPLAY | gr.top.SECT_SYNC_FOUND,
              0xFF | cm.SECT_REPLAY | gr.SECT_RETIMED | gr.top.SECT_SYNC_FOUND | gr.top.SECT_SHORT
              | cm.SECT_ABORT)
    stim.add("XHELD")
    stim.wait(100)


def retimed_replay(stim, data, tag, cut=None):
    """A retimed replay of the held sector: every written byte, or the bytes up to cut.

    cut is the (low, high) range of data bits in which a short pass ends.
    """
    stim.add("XWCLR")
    if cut is None:
        gr.expect_written(stim, data, tag, True, [0] * len(data))
        delivered = len(data)
        short = 0
    else:
        delivered = expect_cut(stim, data, tag, *cut)
        short = gr.top.SECT_SHORT
    gr.command(stim, gr.REPLAY, tag)
    stim.add("WXW 18000", 18000)
    stim.add("XWCHK 0 0 0")
    done = tag | cm.SECT_REPLAY | gr.SECT_RETIMED | gr.top.SECT_SYNC_FOUND | short
    stim.poll(gr.top.SECT_STATUS, done,
              0xFF | cm.SECT_REPLAY | gr.SECT_RETIMED | gr.top.SECT_SYNC_FOUND | gr.top.SECT_SHORT
              | gr.top.SECT_SYNC_MISS | cm.SECT_ABORT)
    stim.read(gr.top.SECT_BYTES, delivered)
    stim.wait(200)


def slip_case(stim, rng, name, count, disk_ppm, pad=LIVE_PAD, looked=None):
    """A capture whose live pass misses the mark, then its retimed replay.

    The live word holds, so the captured samples drift against the symbols
    by the disk offset, and the track goes on past the read gate. looked is
    the number of tail beats the pass can read when it is expected to end
    short, and None when it must deliver every byte.
    """
    data, sector, codes = track(rng, name, count, disk_ppm, pad)
    tag = stim.take_tag()
    slip = net_slip(sector.beats, disk_ppm)
    stim.note(f"{name}: {count} bytes, {sector.beats} beats, pad {pad}, disk {disk_ppm:+.1f} ppm, "
              f"net slip {slip:+.1f} samples")

    # Live pass
    live_settings(stim)
    stim.add(f"I {gr.LEAD:x}", gr.LEAD)
    play_track(stim, codes, sector.beats, TRACK_AFTER)
    stim.add("I 28", 40)
    stim.poll(gr.top.SECT_STATUS, tag | gr.top.SECT_SYNC_MISS,
              0xFF | gr.top.SECT_SYNC_MISS | cm.SECT_REPLAY, timeout=8000)
    gr.buffer_is(stim, gr.HELD, tag)
    stim.read(gr.top.BUF_ERR, 0)

    # Retimed replay
    replay_settings(stim)
    cut = None if looked is None else short_end(sector.beats, looked, slip)
    retimed_replay(stim, data, tag, cut)
    return sector


def held_round(stim, rng, count, tail, follow=False):
    """A noisy live sector and its held replay, bit-exact with the live pass.

    With follow, a second sector of that many bytes enters at the minimum
    gap, and the first is locked while the second runs.
    """
    set_tail(stim, tail)
    stim.note(f"held replay of a {count}-byte noisy sector, tail {tail}"
              + (", next sector at the minimum gap" if follow else ""))
    # Drawn until the live pass has bit errors to repeat.
    for _ in range(16):
        noisy = gr.sector(stim, rng, count, snr_db=HELD_SNR_DB, check_data=False)
        live = gr.model_pass(noisy.codes, 0, stim.active, replay=False)
        if not np.array_equal(live.frame.nrz.reshape(-1)[: live.frame.delivered_bits],
                              gr.ch.bytes_to_bits(noisy.data)[: live.frame.delivered_bits]):
            break
    else:
        raise cm.ModelError("held_round: no draw has bit errors to repeat")
    parts = [noisy]
    if follow:
        parts += [("low", MIN_GAP_LOW), gr.sector(stim, rng, count, snr_db=HELD_SNR_DB, check_data=False)]
    captured = gr.live(stim, parts)
    if any(result.late for result, _ in captured):
        raise cm.ModelError("held_round: the model starts the next sector late")
    (a, a_codes) = captured[0]
    if follow:
        # Locked once the next sector is well under way, whether or not it
        # is captured.
        stim.wait(gr.LEAD + len(a_codes) + MIN_GAP_LOW + 150)
        gr.command(stim, gr.LOCK, a.tag)
        stim.read(gr.top.BUF_ERR, 0)
    stim.wait_sectors()
    gr.check_all(stim)
    gr.buffer_is(stim, gr.LOCKED if follow else gr.HELD, a.tag)
    replay = gr.replay_pass(stim, a_codes, a.tag)
    if not (np.array_equal(replay.frame.nrz, a.frame.nrz)
            and np.array_equal(replay.frame.erasure, a.frame.erasure)
            and np.array_equal(replay.frame.first, a.frame.first)
            and np.array_equal(replay.frame.last, a.frame.last)):
        raise cm.ModelError("held_round: the model replay differs from the live pass")
    if np.array_equal(a.frame.nrz.reshape(-1)[: a.frame.delivered_bits],
                      gr.ch.bytes_to_bits(noisy.data)[: a.frame.delivered_bits]):
        raise cm.ModelError("held_round: the live pass has no bit errors to repeat")
    gr.command(stim, gr.REPLAY, a.tag)
    gr.wait_replays(stim)
    if not follow:
        stim.add("XHELD")
    stim.wait(300)
    gr.check_all(stim)
    gr.buffer_is(stim, gr.LOCKED, a.tag)
    gr.command(stim, gr.RELEASE, a.tag)


# TESTS
def test_tail_held_exact(stim, rng):
    """Held replays with the reset tail and the longest one.

    The gate-low beats after a sector carry random codes, and the next
    sector's first beats follow at the minimum gap in the last round, so a
    pass that delivered any tail beat would differ from its live pass.
    """
    gr.setup(stim, 300)
    stim.write(gr.top.SYNC_CTRL, 0x720)
    stim.write(gr.ALT_SYNC_TOL, 7)
    stim.commit()
    stim.read(CAPT_TAIL, TAIL_RESET, 0x1F)
    held_round(stim, rng, 300, TAIL_RESET)
    held_round(stim, rng, 300, TAIL_MAX)
    held_round(stim, rng, 300, TAIL_MAX, follow=True)

    # A reset in the tail leaves the buffer empty, and the next capture is
    # exact again.
    set_tail(stim, TAIL_MAX)
    stim.note("reset during the tail of a capture")
    clean = gr.sector(stim, rng, 300)
    stim.segment([clean])
    stim.wait(gr.LEAD + len(clean.codes) + 8)
    stim.reset()
    stim.cmd_errors = 0
    stim.replays = 0
    gr.buffer_is(stim, gr.EMPTY, 0)
    stim.read(CAPT_TAIL, TAIL_RESET, 0x1F)
    gr.setup(stim, 300)
    stim.write(gr.top.SYNC_CTRL, 0x720)
    stim.write(gr.ALT_SYNC_TOL, 7)
    stim.commit()
    held_round(stim, rng, 300, TAIL_RESET)
    stim.add("XLIVE 4")


def test_tail_retimed_ppm(stim, rng):
    """Retimed replays of sectors with only the live pad at -1,000 and +1,000 ppm.

    The live word holds, so each pass slips by the disk offset. The forward
    slips of 24.6 and 29.4 samples pass the 24-symbol pad, so the last data
    symbols were read after the gate fell and only the reset tail holds them.
    """
    for count in (3000, 3600):
        slip_settings(stim, count, TAIL_RESET)
        slip_case(stim, rng, f"forward_{count}", count, -DISK_PPM)
        slip_case(stim, rng, f"backward_{count}", count, DISK_PPM)
    stim.add("XLIVE 4")


def test_tail_next_sector(stim, rng):
    """A forward-slipping sector followed at the minimum gap by a sector that runs live.

    The gap carries the rest of the first sector's track, and the second
    sector, written at the disk's nominal rate and phase, carries the mark
    the live pass looks for and must decode exactly. The first is locked
    while the second runs, and its retimed replay must deliver every byte
    from its own beats and the tail, which holds the gap and the second
    sector's first beats.
    """
    count = 3600  # both sectors, since SECTOR_BYTES cannot change at the minimum gap
    for tail in (TAIL_RESET, TAIL_MAX):
        slip_settings(stim, count, tail)
        data, first, first_codes = track(rng, f"first_tail{tail}", count, -DISK_PPM)
        next_data, following, next_codes = track(rng, f"next_tail{tail}", count, 0.0,
                                                 pattern=~MARK & 0xFFFFFFFF, phase=0.0)
        first_tag = stim.take_tag()
        next_tag = stim.take_tag()
        stim.note(f"tail {tail}: {first.beats}-beat sector, net slip "
                  f"{net_slip(first.beats, -DISK_PPM):+.1f} samples, then {following.beats} beats "
                  f"after {MIN_GAP_LOW} gate-low clocks")

        # Live passes
        live_settings(stim)
        expect_live(stim, next_data, next_tag)
        stim.add(f"I {gr.LEAD:x}", gr.LEAD)
        play_track(stim, first_codes, first.beats, MIN_GAP_LOW)
        play_track(stim, next_codes, following.beats, 0)
        stim.add("I 28", 40)
        stim.wait(gr.LEAD + first.beats + MIN_GAP_LOW + 200)
        stim.read(gr.top.SECT_STATUS, first_tag | gr.top.SECT_SYNC_MISS,
                  0xFF | gr.top.SECT_SYNC_MISS | cm.SECT_REPLAY)
        gr.command(stim, gr.LOCK, first_tag)
        stim.read(gr.top.BUF_ERR, 0)
        stim.add("WD 2000", 400)
        stim.poll(gr.top.SECT_STATUS, next_tag, 0xFF)
        stim.read(gr.top.SECT_STATUS, next_tag | gr.top.SECT_SYNC_FOUND,
                  0xFF | gr.top.SECT_SYNC_FOUND | gr.top.SECT_SYNC_MISS | gr.top.SECT_SHORT
                  | gr.top.SECT_LATE | cm.SECT_REPLAY)
        stim.read(gr.top.SECT_BYTES, count)
        gr.buffer_is(stim, gr.LOCKED, first_tag)

        # Retimed replay of the first sector
        replay_settings(stim)
        retimed_replay(stim, data, first_tag)
        gr.buffer_is(stim, gr.HELD, first_tag)

    for slot in range(WORD_BEATS):
        next_captured(stim, rng, slot)
    stim.add(f"XLIVE {2 + 2 * WORD_BEATS:x}")


def next_captured(stim, rng, slot):
    """Two sectors at the minimum gap with the first left unlocked, so the second is captured.

    Its capture starts in the reset tail of the first, in the given slot of
    a buffer word, which the first sector's pad sets. Both decode live, and
    held and retimed replays of the second deliver every byte, the held one
    also repeating its live front-end beats.
    """
    count = 300
    slip_settings(stim, count, TAIL_RESET)
    shift = (slot - (data_bytes_beats(count) + MIN_GAP_LOW)) % WORD_BEATS
    pattern = ~MARK & 0xFFFFFFFF
    first_data, first, first_codes = track(rng, f"slot{slot}_first", count, 0.0,
                                           pad=LIVE_PAD + cm.LANES * shift, pattern=pattern, phase=0.0)
    data, second, codes = track(rng, f"slot{slot}_second", count, 0.0, pattern=pattern, phase=0.0)
    if (first.beats + MIN_GAP_LOW) % WORD_BEATS != slot:
        raise cm.ModelError("next_captured: the second sector starts in the wrong slot")
    first_tag = stim.take_tag()
    tag = stim.take_tag()
    stim.note(f"slot {slot}: {first.beats} beats, then {second.beats} beats after {MIN_GAP_LOW} "
              f"gate-low clocks, captured from slot {slot} of the first one's tail")

    live_settings(stim, pattern)
    expect_live(stim, first_data, first_tag)
    expect_live(stim, data, tag)
    play_second(stim, first_codes, first.beats, codes, second.beats, tag, 0x1000, 400)
    gr.buffer_is(stim, gr.HELD, tag)

    # Held replay
    stim.write(cm.ALT_TR_MODE, cm.TR_MODE_HELD)
    stim.commit()
    held_replay(stim, data, tag, 0x1000, 400)

    # Retimed replay
    stim.write(cm.ALT_TR_MODE, cm.TR_MODE_RETIMED)
    replay_settings(stim, pattern)
    retimed_replay(stim, data, tag)
    gr.buffer_is(stim, gr.HELD, tag)


def test_tail_zero(stim, rng):
    """CAPT_TAIL = 0 keeps the capture to the sector's own beats.

    A held replay stays exact, a capture with the pad that a retimed pass
    needs without a tail replays every byte, and a forward-slipping capture
    with only the live pad ends short where the pass-length rule puts it.
    """
    gr.setup(stim, 300)
    stim.write(gr.top.SYNC_CTRL, 0x720)
    stim.write(gr.ALT_SYNC_TOL, 7)
    stim.commit()
    held_round(stim, rng, 300, 0)

    full_bytes = 1600
    slip_settings(stim, full_bytes, 0)
    slip_case(stim, rng, "full_pad", full_bytes, -DISK_PPM, pad=FULL_PAD)

    # 2,000 beats at -1,000 ppm slip by 16 samples, midway between two
    # steps of the pass length, and the data end inside the gate.
    short_bytes = data_bytes(2000)
    slip_settings(stim, short_bytes, 0)
    slip_case(stim, rng, "live_pad", short_bytes, -DISK_PPM, looked=0)
    stim.add("XLIVE 3")


def test_tail_buffer_end(stim, rng):
    """Sectors whose tail meets the end of the 5,120-beat buffer.

    No capture overflows, since every sector fits. A held replay of a
    5,118-beat sector stays exact. At -390.625 ppm every pass slips by
    about 16 samples, midway between two steps of the pass length, with
    the data inside the gate. Sectors of 5,100 and 5,118 beats keep 20
    and 2 beats of tail, both enough, and deliver every byte. A sector of
    5,120 beats keeps none and ends short where the pass-length rule puts
    it without a tail.
    """
    held_beats = 5118
    held_bytes = (cm.LANES * held_beats - 64 - 32 - 48) // cm.LANES
    gr.setup(stim, held_bytes)
    set_tail(stim, TAIL_MAX)
    stim.note(f"held replay of a {held_beats}-beat sector, tail {TAIL_MAX}")
    long_sector = gr.sector(stim, rng, held_bytes, preamble=64, pad=48)
    if len(long_sector.codes) != held_beats:
        raise cm.ModelError("tail_buffer_end: the held sector has the wrong length")
    [(a, a_codes)] = gr.live(stim, long_sector)
    stim.wait_sectors(12000)
    gr.check_all(stim)
    gr.buffer_is(stim, gr.HELD, a.tag)
    stim.read(gr.top.BUF_ERR, 0)
    gr.replay_pass(stim, a_codes, a.tag, long_sector.data)
    gr.command(stim, gr.REPLAY, a.tag)
    gr.wait_replays(stim)
    stim.add("XHELD")
    gr.check_all(stim)
    gr.command(stim, gr.RELEASE, a.tag)

    for beats in (5100, 5118, BUFFER_BEATS):
        count = data_bytes(beats)
        slip_settings(stim, count, TAIL_MAX)
        looked = BUFFER_BEATS - beats
        slip_case(stim, rng, f"tail_room_{looked}", count, BUFFER_DISK_PPM,
                  looked=0 if looked == 0 else None)

    late_start(stim, rng, BUFFER_BEATS - LATE_SLOT)
    late_start(stim, rng, BUFFER_BEATS - LATE_SLOT + 1)
    stim.add("XLIVE 5")


def late_start(stim, rng, beats):
    """A long sector captured from slot LATE_SLOT of a short sector's tail.

    Counted from slot 0 of its first word, a sector of 5,120 - LATE_SLOT
    beats fills the buffer, has no tail and replays held exactly. One beat
    more overflows. The short sector carries a mark the live pass does not
    look for, so it delivers nothing.
    """
    count = data_bytes(beats)
    slip_settings(stim, count, TAIL_MAX)
    stim.write(cm.ALT_TR_MODE, cm.TR_MODE_HELD)
    stim.commit()
    pattern = ~MARK & 0xFFFFFFFF
    short_beats = data_bytes_beats(100)
    short_beats += (LATE_SLOT - short_beats - MIN_GAP_LOW) % WORD_BEATS
    _, short, short_codes = track(rng, f"late_short_{beats}", data_bytes(short_beats), 0.0, phase=0.0)
    data, sector, codes = track(rng, f"late_{beats}", count, 0.0, pattern=pattern, phase=0.0)
    if (short.beats + MIN_GAP_LOW) % WORD_BEATS != LATE_SLOT or sector.beats != beats:
        raise cm.ModelError("late_start: the long sector starts in the wrong slot")
    short_tag = stim.take_tag()
    tag = stim.take_tag()
    overflow = beats + LATE_SLOT > BUFFER_BEATS
    stim.note(f"{sector.beats} beats from slot {LATE_SLOT} of a {short.beats}-beat sector's tail"
              + (", one beat too many" if overflow else ""))

    live_settings(stim, pattern)
    expect_live(stim, data, tag)
    play_second(stim, short_codes, short.beats, codes, sector.beats, tag, 0x4000, 6000)
    if overflow:
        stim.read(gr.top.BUF_ERR, gr.ERR_OVERFLOW)
        gr.buffer_is(stim, gr.INVALID)
        stim.read(gr.top.IRQ_STATUS, gr.IRQ_OVERFLOW, gr.IRQ_OVERFLOW)
        stim.write(gr.top.IRQ_STATUS, gr.IRQ_OVERFLOW)
        gr.clear_errors(stim)
        return
    stim.read(gr.top.BUF_ERR, 0)
    gr.buffer_is(stim, gr.HELD, tag)
    held_replay(stim, data, tag, 0x4000, 6000)


TESTS = {
    "tail_held_exact": test_tail_held_exact,
    "tail_retimed_ppm": test_tail_retimed_ppm,
    "tail_next_sector": test_tail_next_sector,
    "tail_zero": test_tail_zero,
    "tail_buffer_end": test_tail_buffer_end,
}


def register(space):
    """Add the capture-tail tests to gen_top's table."""
    space["TESTS"].update(TESTS)
