import crb_model as cm
import gen_loops as gl
import gen_retry as gr
import gen_slip as gs

CASE_BYTES = 2048
NEXT_BYTES = 1024
LIVE_LIMIT = gs.LIVE_LIMIT
SWITCH_SYMBOL = cm.reset_value("TR_SWITCH")  # lock is judged from here in a pass without a seed
FROZEN_INTEGRAL = 0x1F00  # ki of 31, so F holds at the negative limit
STATUS_FIELDS = 0x3FFFFF  # every defined SECT_STATUS bit
REPLAY_CTRL = gl.TR_LOOP_EN | gl.TR_ZPS_EN

# No-seed cases: disk ppm, phase at the first beat in UI, live zero-phase start
NOSEED_CASES = (
    (-1000.0, 0.48, False),
    (-1000.0, -0.48, False),
    (-1000.0, 0.10, True),
    (-1000.0, -0.30, True),
    (-1000.0, 0.25, False),
    (-1000.0, -0.05, True),
    (-500.0, 0.25, True),
    (-500.0, -0.15, False),
    (-500.0, 0.40, False),
    (-500.0, -0.45, True),
    (0.0, 0.0, True),
    (0.0, -0.35, False),
    (0.0, 0.48, False),
    (500.0, -0.25, True),
    (500.0, 0.20, False),
    (500.0, -0.48, False),
    (500.0, 0.35, True),
    (1000.0, -0.48, False),
    (1000.0, 0.48, False),
    (1000.0, 0.15, True),
    (1000.0, 0.30, True),
    (1000.0, -0.25, False),
    (1000.0, 0.05, True),
)
ZPS_OFF_CASES = (
    (1000.0, 0.25, True),
    (1000.0, -0.05, False),
    (1000.0, 0.40, True),
    (-1000.0, -0.25, True),
    (-1000.0, 0.05, False),
    (-1000.0, -0.40, True),
)


# HELPERS
def fest_setup(stim, count):
    """Loop channel, retimed passes by request, loss of lock at its reset setting."""
    delay = gr.retimed_setup(stim, count)
    stim.write(cm.ALT_TR_MODE, cm.TR_MODE_RETIMED)
    stim.write(cm.FLT_AUTOLOCK, 0)
    stim.write(cm.ALT_SPAN, 0)
    stim.write(gr.top.CTRL, gr.CAPTURE_EN | gr.AUTO_RELEASE)
    stim.commit()
    return delay


def live_settings(stim, ctrl, freq=0, pattern=~gs.MARK):
    stim.write(gl.TR_CTRL, ctrl)
    stim.write(gl.TR_FREQ, freq & 0xFFFFF)
    stim.write(gl.TR_PHASE, 0)
    stim.write(gr.top.SYNC_PATTERN, pattern & 0xFFFFFFFF)
    stim.commit()


def written_sector(rng, name, count, ppm, phase, pattern=gs.MARK):
    data = gr.top.random_data(rng, count)
    channel = gl.Channel(phase=phase, ppm=ppm, seed=int(rng.integers(1, 1 << 30)))
    sector = gl.loop_sector(rng, name, data, channel, pattern=pattern)
    sector.lock_from = SWITCH_SYMBOL
    return data, sector


def capture(stim, rng, delay, name, ppm, phase, ctrl, freq=0, count=CASE_BYTES):
    """One live pass that looks for the inverted mark, so it delivers nothing and stays held."""
    data, sector = written_sector(rng, name, count, ppm, phase)
    tag = stim.take_tag()
    stim.note(f"{name}: disk {ppm:+.0f} ppm, start {phase:+.2f} UI, live TR_CTRL {ctrl}, "
              f"TR_FREQ {freq}, {sector.beats} beats, tag {tag}")
    live_settings(stim, ctrl, freq)
    gr.play_closed(stim, sector, delay)
    stim.poll(gr.top.SECT_STATUS, tag | gr.top.SECT_SYNC_MISS,
              0xFF | gr.top.SECT_SYNC_MISS | cm.SECT_REPLAY, timeout=8000)
    gr.buffer_is(stim, gr.HELD, tag)
    return data, sector, tag


def retimed_replay(stim, data, sector, tag, ctrl=REPLAY_CTRL):
    """A retimed pass that must deliver every written byte with no erasure and report lock.

    The preamble decisions are judged from TR_SWITCH on (XRPLLOCK), and the
    sector status must show lock, no fault kind and no loss of lock, with
    LOCK_LOST clear in the interrupt status.
    """
    stim.write(gl.TR_CTRL, ctrl)
    stim.write(gl.TR_FREQ, 0)
    stim.write(gr.top.SYNC_PATTERN, gs.MARK)
    stim.commit()
    stim.write(gr.top.IRQ_STATUS, gr.top.IRQ_ALL)
    stim.add("XWCLR")
    gr.expect_written(stim, data, tag, True, [0] * len(data))
    stim.add("XRPLLOCK")
    gr.command(stim, gr.REPLAY, tag)
    stim.add("WXW 6000", sector.beats + 300)
    stim.add("XWCHK 0 0 0")
    stim.add("XRPLLOCKCHK")
    stim.poll(gr.top.SECT_STATUS, tag | cm.SECT_REPLAY, 0xFF | cm.SECT_REPLAY)
    done = tag | gr.top.SECT_SYNC_FOUND | cm.SECT_REPLAY | gr.top.SECT_LOCKED | gr.SECT_RETIMED
    stim.read(gr.top.SECT_STATUS, done, STATUS_FIELDS)
    stim.read(gr.top.SECT_BYTES, len(data))
    stim.read(gr.top.IRQ_STATUS, 0, gr.top.IRQ_LOCK_LOST)
    stim.wait(200)


def noseed_cases(stim, rng, cases, ctrl, prefix):
    delay = fest_setup(stim, CASE_BYTES)
    for index, (ppm, phase, live_zps) in enumerate(cases):
        live_ctrl = gl.TR_ZPS_EN if live_zps else 0
        data, sector, tag = capture(stim, rng, delay, f"{prefix}{index}_{int(ppm):+d}", ppm, phase,
                                    live_ctrl)
        retimed_replay(stim, data, sector, tag, ctrl)
    stim.add(f"XLIVE {len(cases):x}")


# TESTS
def test_retimed_noseed_ppm(stim, rng):
    """Retimed passes of captures taken with the live loop off, so no seed is offered.

    Disk offsets of -1,000 to +1,000 ppm, starts up to 0.48 UI either way,
    live zero-phase start on or off, each with its own noise seed and data.
    """
    noseed_cases(stim, rng, NOSEED_CASES, REPLAY_CTRL, "noseed")


def test_retimed_noseed_zps_off(stim, rng):
    """The same at +1,000 and -1,000 ppm with ZPS_EN = 0 for the pass.

    The pass then moves no phase and only estimates the frequency from its
    two preamble pairs, so acquisition and tracking must pull in whatever
    phase the capture holds.
    """
    noseed_cases(stim, rng, ZPS_OFF_CASES, gl.TR_LOOP_EN, "zps_off")


def test_retimed_seed_kept(stim, rng):
    """Retimed passes of captures whose live loop offers a seed.

    In the first case the live integral shift is 31 with TR_FREQ at the
    negative live limit, so no error moves F off it and the seed is
    -33,554 whichever rule offers it. RB_FREQ after the live pass shows
    that F stayed there. The other cases run the live loop at its reset
    gains, pinned against the limit by the disk offset most of the time,
    and offer whatever seed the loop reached.
    """
    delay = fest_setup(stim, CASE_BYTES)
    live_ctrl = gl.TR_LOOP_EN | gl.TR_ZPS_EN
    acq = cm.reset_value("TR_GAIN_ACQ")
    trk = cm.reset_value("TR_GAIN_TRK")
    cases = (
        (1000.0, 0.30, -LIVE_LIMIT, True),
        (1000.0, -0.20, 0, False),
        (-1000.0, -0.45, 0, False),
    )
    for index, (ppm, phase, freq, pinned) in enumerate(cases):
        integral = FROZEN_INTEGRAL if pinned else 0
        stim.write(cm.TR_GAIN_ACQ, acq | integral)
        stim.write(cm.TR_GAIN_TRK, trk | integral)
        data, sector, tag = capture(stim, rng, delay, f"seed{index}_{int(ppm):+d}", ppm, phase,
                                    live_ctrl, freq)
        if pinned:
            stim.add(f"RRANGES {cm.RB_FREQ:03x} {freq & 0xFFFFF:x} {freq & 0xFFFFF:x} fffff")
        retimed_replay(stim, data, sector, tag)
    stim.write(cm.TR_GAIN_ACQ, acq)
    stim.write(cm.TR_GAIN_TRK, trk)
    stim.commit()
    stim.add(f"XLIVE {len(cases):x}")


def test_retimed_noseed_next(stim, rng):
    """A capture with no seed followed at the minimum gap by the next sector.

    The live loop and zero-phase start are off with the word at 0. The
    first sector is at +1,000 or -1,000 ppm and carries the mark the live
    pass does not look for, so it delivers nothing live. The second, at
    the nominal rate and phase, carries the inverted mark and decodes live
    with no erasure. The first is locked while it is captured, and its
    retimed pass delivers every byte and reports lock. XRPLLOCK then judges
    the pass against the second sector's record, which has the same
    preamble, lock symbol and equalizer delay.
    """
    delay = fest_setup(stim, NEXT_BYTES)
    for index, (ppm, phase) in enumerate(((1000.0, 0.30), (-1000.0, -0.45))):
        data, first = written_sector(rng, f"next{index}_{int(ppm):+d}", NEXT_BYTES, ppm, phase)
        next_data, second = written_sector(rng, f"next{index}_follow", NEXT_BYTES, 0.0, 0.0,
                                           pattern=~gs.MARK & 0xFFFFFFFF)
        tag = stim.take_tag()
        next_tag = stim.take_tag()
        stim.note(f"next{index}: {first.beats} beats at {ppm:+.0f} ppm, then {second.beats} beats at "
                  f"0 ppm after {gs.NEXT_IDLE} gate-low clocks, tags {tag} and {next_tag}")

        # Live passes
        live_settings(stim, 0)
        stim.add("XWCLR")
        gr.expect_written(stim, next_data, next_tag, False, [0] * NEXT_BYTES)
        gs.play_pair(stim, [(data, first, tag), (next_data, second, next_tag)], delay)
        stim.wait(200)
        gr.command(stim, gr.LOCK, tag)
        stim.read(gr.top.BUF_ERR, 0)
        stim.add("WXW 8000", first.beats + second.beats + 300)
        stim.add("XWCHK 0 0 0")
        stim.poll(gr.top.SECT_STATUS, next_tag, 0xFF)
        stim.read(gr.top.SECT_STATUS, next_tag | gr.top.SECT_SYNC_FOUND,
                  0xFF | gr.top.SECT_SYNC_FOUND | gr.top.SECT_SYNC_MISS | gr.top.SECT_SHORT
                  | gr.top.SECT_LATE | cm.SECT_REPLAY | gr.SECT_FAULT)
        stim.read(gr.top.SECT_BYTES, NEXT_BYTES)
        gr.buffer_is(stim, gr.LOCKED, tag)

        # Retimed pass of the first
        retimed_replay(stim, data, first, tag)
        gr.buffer_is(stim, gr.HELD, tag)
    stim.add("XLIVE 2")


TESTS = {
    "retimed_noseed_ppm": test_retimed_noseed_ppm,
    "retimed_noseed_zps_off": test_retimed_noseed_zps_off,
    "retimed_seed_kept": test_retimed_seed_kept,
    "retimed_noseed_next": test_retimed_noseed_next,
}


def register(space):
    """Add the retimed no-seed tests to gen_top's table."""
    space["TESTS"].update(TESTS)
