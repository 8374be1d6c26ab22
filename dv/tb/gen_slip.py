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
    tag = stim.next_tag
    stim.next_tag = (tag + 1) % cm.TAG_MOD
    stim.note(f"{name}: disk {ppm:+.0f} ppm, live word at {live_freq:+d}, {sector.beats} beats, "
              f"pad {pad}")

    # Live pass
    stim.write(gl.TR_CTRL, gl.TR_ZPS_EN)
    stim.write(gl.TR_FREQ, live_freq & 0xFFFFF)
    stim.write(gr.top.SYNC_PATTERN, ~MARK & 0xFFFFFFFF)
    stim.commit()
    gr.play_closed(stim, sector, delay)
    stim.poll(gr.top.SECT_STATUS, tag | gr.top.SECT_SYNC_MISS,
              0xFF | gr.top.SECT_SYNC_MISS | cm.SECT_REPLAY, timeout=8000)
    gr.buffer_is(stim, gr.HELD, tag)

    # Retimed replay
    stim.write(gl.TR_CTRL, gl.TR_LOOP_EN | gl.TR_ZPS_EN)
    stim.write(gl.TR_FREQ, 0)
    stim.write(gr.top.SYNC_PATTERN, MARK)
    stim.commit()
    stim.add("XWCLR")
    gr.expect_written(stim, data, tag, True, [0] * count)
    gr.command(stim, gr.REPLAY, tag)
    stim.add("WXW 16000", 16000)
    stim.add("XWCHK 0 0 0")
    done = tag | cm.SECT_REPLAY | gr.SECT_RETIMED | gr.top.SECT_SYNC_FOUND
    stim.poll(gr.top.SECT_STATUS, done,
              0xFF | cm.SECT_REPLAY | gr.SECT_RETIMED | gr.top.SECT_SYNC_FOUND | cm.SECT_ABORT)
    stim.wait(200)


def slip_setup(stim, count):
    delay = gr.retimed_setup(stim, count)
    stim.write(cm.ALT_TR_MODE, cm.TR_MODE_RETIMED)
    stim.write(gr.FLT_LOL, 0xFFFFFFFF)
    stim.write(gr.FLT_AUTOLOCK, 0)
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
    """A forward-slipping retimed replay of a capture with only the live pad.

    The last written symbols lie past the gate, and the pass reaches them
    through the capture's tail, so it delivers every byte as a live pass
    at the disk's own rate would.
    """
    delay = slip_setup(stim, SHORT_PAD_BYTES)
    slip_case(stim, rng, delay, -1000.0, -LIVE_LIMIT, SHORT_PAD_BYTES, LIVE_PAD)
    stim.add("XLIVE 1")


TESTS = {
    "retimed_slip_limit": test_retimed_slip_limit,
    "retimed_slip_short_pad": test_retimed_slip_short_pad,
}


def register(space):
    """Add the slip tests to gen_top's table."""
    space["TESTS"].update(TESTS)
