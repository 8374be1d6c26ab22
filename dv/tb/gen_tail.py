import numpy as np

import crb_model as cm
import gen_loops as gl
import gen_retry as gr

CAPT_TAIL = 0x1E8
TAIL_RESET = 12  # beats
TAIL_MAX = 31
BUFFER_BEATS = 5120
MIN_GAP_LOW = 7  # gate-low beats between two sectors at the minimum gap
LIVE_PAD = 24  # symbols, the pad a live pass needs
FULL_PAD = 24 + 88  # the live pad and the 82 symbols a retimed pass needs without a tail
PREAMBLE = gl.LOCK_PREAMBLE
MARK = 0xDDE14975
HELD_SNR_DB = 10.0  # low enough that the live pass has bit errors to repeat
DISK_PPM = 1000.0
LIVE_PPM = 500.0  # the live word's offset, at the live loop's limit
EQ_DELAY = 3  # symbols from an equalized sample back to its decided bit
PASS_END = 20  # samples a retimed beat must leave before the end of the captured samples
END_SLACK = 3  # samples of net slip either side of the estimate, so the last beat is known


# HELPERS
def word_freq(ppm):
    """TR_FREQ that turns the word against a disk offset of ppm."""
    return int(round(-ppm * 1e-6 * cm.LANES * gl.PHASE_STEPS * gl.FREQ_ONE))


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


def net_slip(beats, disk_ppm, live_ppm):
    """Net forward slip in samples at the end of a retimed pass.

    The de-rotation takes the live word's moves back out, so the replay
    slips by the disk offset and the live word's offset together.
    Negative disk_ppm samples the written symbols faster.
    """
    return (live_ppm - disk_ppm) * 1e-6 * cm.LANES * beats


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
    delay = gr.retimed_setup(stim, count)
    stim.write(cm.ALT_TR_MODE, cm.TR_MODE_RETIMED)
    stim.write(gr.FLT_LOL, 0xFFFFFFFF)
    stim.write(gr.FLT_AUTOLOCK, 0)
    stim.write(cm.ALT_SPAN, 0)
    stim.write(gr.top.SYNC_CTRL, cm.reset_value("SYNC_CTRL"))
    stim.write(gr.top.CTRL, gr.CAPTURE_EN | gr.AUTO_RELEASE)
    stim.commit()
    set_tail(stim, tail)
    return delay


def live_settings(stim, live_ppm, pattern=~MARK, zps=True):
    """Live loop off, the word turning at live_ppm, and a mark the sector does not carry."""
    stim.write(gl.TR_CTRL, gl.TR_ZPS_EN if zps else 0)
    stim.write(gl.TR_FREQ, word_freq(live_ppm) & 0xFFFFF)
    stim.write(gr.top.SYNC_PATTERN, pattern & 0xFFFFFFFF)
    stim.commit()


def replay_settings(stim):
    stim.write(gl.TR_CTRL, gl.TR_LOOP_EN | gl.TR_ZPS_EN)
    stim.write(gl.TR_FREQ, 0)
    stim.write(gr.top.SYNC_PATTERN, MARK)
    stim.commit()


def slip_sector(stim, rng, name, count, disk_ppm, pad=LIVE_PAD, pattern=MARK):
    data = gr.top.random_data(rng, count)
    channel = gl.Channel(phase=0.25, ppm=disk_ppm, seed=int(rng.integers(1, 1 << 30)))
    return data, gl.loop_sector(rng, name, data, channel, pad=pad, pattern=pattern)


def take_tag(stim):
    tag = stim.next_tag
    stim.next_tag = (tag + 1) % cm.TAG_MOD
    return tag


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


def slip_case(stim, rng, delay, name, count, disk_ppm, live_ppm, pad=LIVE_PAD, looked=None):
    """A capture whose live pass misses the mark, then its retimed replay.

    The live loop is off and the word turns at live_ppm, so the captured
    samples drift against the symbols by both offsets. looked is the number
    of tail beats the pass can read when the pass is expected to end short,
    and None when it must deliver every byte.
    """
    data, sector = slip_sector(stim, rng, name, count, disk_ppm, pad)
    tag = take_tag(stim)
    slip = net_slip(sector.beats, disk_ppm, live_ppm)
    stim.note(f"{name}: {count} bytes, {sector.beats} beats, pad {pad}, disk {disk_ppm:+.0f} ppm, "
              f"word at {live_ppm:+.0f} ppm, net slip {slip:+.1f} samples")

    # Live pass
    live_settings(stim, live_ppm)
    gr.play_closed(stim, sector, delay)
    stim.poll(gr.top.SECT_STATUS, tag | gr.top.SECT_SYNC_MISS,
              0xFF | gr.top.SECT_SYNC_MISS | cm.SECT_REPLAY, timeout=8000)
    gr.buffer_is(stim, gr.HELD, tag)
    stim.read(gr.top.BUF_ERR, 0)

    # Retimed replay
    replay_settings(stim)
    cut = None if looked is None else short_end(sector.beats, looked, slip)
    retimed_replay(stim, data, tag, cut)
    return sector


def held_round(stim, rng, count, tail, follow=None):
    """A noisy live sector and its held replay, bit-exact with the live pass.

    With follow, a second sector of that many bytes enters at the minimum
    gap, and the first is locked while the second runs.
    """
    set_tail(stim, tail)
    stim.note(f"held replay of a {count}-byte noisy sector, tail {tail}"
              + (f", next sector at the minimum gap" if follow else ""))
    noisy = gr.sector(stim, rng, count, snr_db=HELD_SNR_DB, check_data=False)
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
    if np.array_equal(
            a.frame.nrz.reshape(-1)[: a.frame.delivered_bits],
            gr.ch.bytes_to_bits(noisy.data)[: a.frame.delivered_bits]):
        raise cm.ModelError("held_round: the sector has no bit errors to repeat")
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
    stim.add("XLIVE 3")


def test_tail_retimed_ppm(stim, rng):
    """Retimed replays of sectors with only the live pad, slipping both ways.

    The live word turns at the live limit against the disk, so each pass
    slips by 1,500 ppm of its samples, which the reset tail must cover.
    """
    for count in (1600, 2400):
        delay = slip_settings(stim, count, TAIL_RESET)
        slip_case(stim, rng, delay, f"forward_{count}", count, -DISK_PPM, LIVE_PPM)
        slip_case(stim, rng, delay, f"backward_{count}", count, DISK_PPM, -LIVE_PPM)
    stim.add("XLIVE 4")


def test_tail_next_sector(stim, rng):
    """A forward-slipping sector followed at the minimum gap by a sector that runs live.

    The second sector matches the live word (loop off, open-loop phase and
    frequency), carries the mark the live pass
    looks for and must decode exactly. The first is locked while the second
    runs, and its retimed replay must deliver every byte from its own beats
    and the tail, which holds the gap and the second sector's first beats.
    """
    count = 1200  # both sectors, since SECTOR_BYTES cannot change at the minimum gap
    for tail in (TAIL_RESET, TAIL_MAX):
        delay = slip_settings(stim, count, tail)
        data, first = slip_sector(stim, rng, f"first_tail{tail}", count, -DISK_PPM)
        next_data = gr.top.random_data(rng, count)
        channel = gl.Channel(phase=0.0, ppm=LIVE_PPM, reference=0, seed=int(rng.integers(1, 1 << 30)))
        following = gl.loop_sector(rng, f"next_tail{tail}", next_data, channel, pattern=~MARK & 0xFFFFFFFF)
        first_tag = take_tag(stim)
        next_tag = take_tag(stim)
        stim.note(f"tail {tail}: {first.beats}-beat sector, then {following.beats} beats "
                  f"after {MIN_GAP_LOW} gate-low clocks")

        # Live passes
        # With the loop off the word is loaded with TR_PHASE at each sector
        # start. The second sector's phase is set against word 0 and
        # zero-phase start stays off, so that load aligns it exactly.
        live_settings(stim, LIVE_PPM, zps=False)
        for k, byte in enumerate(next_data):
            flags = int(k == 0) | int(k == count - 1) << 1
            stim.add(f"E {int(byte):02x} 00 {flags:x} {next_tag:02x}")
        stim.add(f"I {gr.LEAD:x}", gr.LEAD)
        gl.emit_sector(stim, first, delay)
        stim.add(f"I {MIN_GAP_LOW:x}", MIN_GAP_LOW)
        gl.emit_sector(stim, following, delay)
        stim.add("I 28", 40)
        stim.add(f"WB c8 {first.beats + 400:x}", 200)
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
    stim.add("XLIVE 2")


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
    delay = slip_settings(stim, full_bytes, 0)
    slip_case(stim, rng, delay, "full_pad", full_bytes, -DISK_PPM, LIVE_PPM, pad=FULL_PAD)

    # 2,000 beats slip by 24 samples, midway between two steps of the pass length.
    short_bytes = data_bytes(2000)
    delay = slip_settings(stim, short_bytes, 0)
    slip_case(stim, rng, delay, "live_pad", short_bytes, -DISK_PPM, LIVE_PPM, looked=0)
    stim.add("XLIVE 3")


def test_tail_buffer_end(stim, rng):
    """Sectors whose tail meets the end of the 5,120-beat buffer.

    Neither capture overflows, since the sector itself fits. A held replay
    of a 5,118-beat sector stays exact. A retimed replay of a 5,100-beat
    sector reads the 20 tail beats that fit and delivers every byte. One of
    5,118 beats has 2 tail beats, fewer than its slip needs, and ends short
    where the pass-length rule puts it with those 2 beats read.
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

    fit_beats = 5100
    fit_bytes = data_bytes(fit_beats)
    delay = slip_settings(stim, fit_bytes, TAIL_MAX)
    slip_case(stim, rng, delay, "tail_fits_20", fit_bytes, -DISK_PPM, LIVE_PPM)

    # A live word at +368 ppm makes the net slip 56 samples, midway between
    # two steps of the pass length.
    cut_beats = 5118
    cut_bytes = data_bytes(cut_beats)
    delay = slip_settings(stim, cut_bytes, TAIL_MAX)
    slip_case(stim, rng, delay, "tail_fits_2", cut_bytes, -DISK_PPM, 368.0,
              looked=BUFFER_BEATS - cut_beats)
    stim.add("XLIVE 3")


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
