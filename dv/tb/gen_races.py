import crb_model as cm
from crb_model import FLT_AUTOLOCK, FLT_LOL
import gen_loops as gl
import gen_retry as gr

# LOSS OF LOCK AND THE NEXT CAPTURE
CARRY_BYTES = 400
CARRY_GAP = 7  # idle beats, so the second sector starts at the minimum gap
CARRY_WAIT = 150  # idle beats, enough for the first sector's status to be posted
AUTOLOCK_NO_LOL = 0x16  # reset mask less the loss-of-lock kind
RAMP_UI = 4.0  # over RAMP_SYMBOLS, far beyond the loop's frequency range
RAMP_SYMBOLS = 400
RAMP_FIRST = gl.LOCK_PREAMBLE + 32 + 1000
SECT_LOL = 1 << 19
SECT_KINDS = 0xF << 16
ANY = [0xFF] * CARRY_BYTES  # every erasure allowed
CLEAN = [0] * CARRY_BYTES

# COMMAND TIMING
# A BUF_CMD write is registered at the second rising edge after the command
# thread resumes, and a read takes three clocks. Beats queued right after WQ
# are sampled from the next rising edge on, one per clock.
WRITE_CLOCKS = 2
READ_CLOCKS = 3
SWEEP = range(-4, 5)
RACE_BYTES = 160


def carry_sector(rng, name, ramp):
    events = [(gl.EVENT_PHASE, RAMP_FIRST, RAMP_FIRST + RAMP_SYMBOLS, RAMP_UI, 0.0)] if ramp else []
    channel = gl.Channel(phase=0.25, ppm=100.0, seed=int(rng.integers(1, 1 << 30)), events=events)
    data = gr.top.random_data(rng, CARRY_BYTES)
    return data, gl.loop_sector(rng, name, data, channel)


def sector_status(stim, tag, ramp):
    """Status of a live closed-loop sector: the loss-of-lock kind with the ramp, lock without."""
    value = tag | gr.top.SECT_SYNC_FOUND | (SECT_LOL if ramp else gr.top.SECT_LOCKED)
    mask = 0xFF | gr.top.SECT_SYNC_FOUND | cm.SECT_REPLAY | SECT_KINDS
    if not ramp:
        mask |= gr.top.SECT_LOCKED
    stim.poll(gr.top.SECT_STATUS, value, mask)


def held_status(stim, tag, lost):
    value = gr.HELD | tag << 8 | (cm.BUF_LOCK_LOST if lost else 0)
    stim.read(gr.top.BUF_STATUS, value, gr.BUF_STATE_MASK | cm.BUF_PENDING | gr.BUF_TAG_MASK
              | cm.BUF_LOCK_LOST)


def carry_case(stim, rng, delay, name, first_ramp, second_ramp, gap):
    """Sector A, then B captured after it, and B's replay in automatic mode.

    B's BUF_STATUS.LOCK_LOST follows B alone, whatever A declared, and the
    automatic mode runs B's replay retimed only when B lost lock. With gap
    None, B starts at the minimum gap, while A's loss of lock is still shown
    and before A's status is posted. Otherwise A's status and held state are
    checked first and B follows gap idle beats later.
    """
    data_a, sector_a = carry_sector(rng, f"{name}_a", first_ramp)
    data_b, sector_b = carry_sector(rng, f"{name}_b", second_ramp)
    tag_a = stim.take_tag()
    tag_b = stim.take_tag()
    stim.note(f"{name}: A {'loses lock' if first_ramp else 'clean'}, "
              f"B {'loses lock' if second_ramp else 'clean'}, "
              f"{'minimum gap' if gap is None else f'{gap} idle beats'} between them")

    # Sector A
    stim.add("XWCLR")
    gr.expect_written(stim, data_a, tag_a, False, ANY if first_ramp else CLEAN)
    stim.add(f"I {gr.LEAD:x}", gr.LEAD)
    sector_a.channel.run_on = CARRY_GAP if gap is None else gr.CLOSED_IDLE
    gl.emit_sector(stim, sector_a, delay)
    if gap is None:
        stim.add(f"I {CARRY_GAP:x}", CARRY_GAP)
    else:
        stim.add(f"I {gap:x}", gap)

    # Sector B follows at once, or after A's checks
    def play_b():
        sector_b.channel.run_on = gr.CLOSED_IDLE
        gl.emit_sector(stim, sector_b, delay)
        stim.add(f"I {gr.CLOSED_IDLE:x}", gr.CLOSED_IDLE)

    if gap is None:
        play_b()
    stim.add("WXW 8000", 8000)
    stim.add("XWCHK ffff ffff 0" if first_ramp else "XWCHK 0 0 0")
    stim.add("XWCLR")
    gr.expect_written(stim, data_b, tag_b, False, ANY if second_ramp else CLEAN)
    sector_status(stim, tag_a, first_ramp)
    if gap is not None:
        held_status(stim, tag_a, first_ramp)
        play_b()
    stim.add("WXW 8000", 8000)
    stim.add("XWCHK ffff ffff 0" if second_ramp else "XWCHK 0 0 0")
    sector_status(stim, tag_b, second_ramp)

    # B held, its own lock state
    held_status(stim, tag_b, second_ramp)
    stim.read(gr.top.BUF_ERR, 0)

    # Replay of B in automatic mode
    stim.add("XWCLR")
    gr.expect_written(stim, data_b, tag_b, True, ANY if second_ramp else CLEAN)
    gr.command(stim, gr.REPLAY, tag_b)
    stim.read(gr.top.BUF_ERR, 0)
    stim.add("WXW 12000", 12000)
    stim.add("XWCHK ffff ffff 0" if second_ramp else "XWCHK 0 0 0")
    stim.poll(gr.top.SECT_STATUS, tag_b | cm.SECT_REPLAY | (cm.SECT_RETIMED if second_ramp else 0),
              0xFF | cm.SECT_REPLAY | cm.SECT_RETIMED | cm.SECT_ABORT)
    stim.read(gr.top.BUF_STATUS, gr.LOCKED | tag_b << 8 | (cm.BUF_LOCK_LOST if second_ramp else 0),
              gr.BUF_STATE_MASK | cm.BUF_PENDING | gr.BUF_TAG_MASK | cm.BUF_LOCK_LOST)
    gr.command(stim, gr.RELEASE, tag_b)
    held_status(stim, tag_b, second_ramp)
    stim.read(gr.top.BUF_ERR, 0)
    stim.write(gr.top.IRQ_STATUS, gr.top.IRQ_ALL)


def test_buf_lol_carry(stim, rng):
    """BUF_STATUS.LOCK_LOST of a capture that follows a sector with a loss of lock.

    Loss of lock is declared by a 4 UI phase ramp at its reset settings, and
    FLT_AUTOLOCK leaves out the loss-of-lock kind, so the sector that lost
    lock stays held and the next sector's capture completes. A loss of lock
    of an earlier sector never counts for a capture, so a clean B that locks
    has LOCK_LOST clear and its replay in automatic mode runs held. A B that
    loses lock itself has LOCK_LOST set and its replay runs retimed.
    """
    gr.setup(stim, CARRY_BYTES)
    delay = gl.program_loops(gr.top_space, stim, timing=True, data_bytes=CARRY_BYTES)
    stim.write(FLT_LOL, cm.reset_value("FLT_LOL"))
    stim.write(FLT_AUTOLOCK, AUTOLOCK_NO_LOL)
    stim.write(cm.ALT_TR_MODE, cm.TR_MODE_AUTO)
    stim.commit()
    stim.write(gr.top.IRQ_STATUS, gr.top.IRQ_ALL)
    carry_case(stim, rng, delay, "no_loss", False, False, None)
    carry_case(stim, rng, delay, "carry_gap", True, False, None)
    carry_case(stim, rng, delay, "carry_posted", True, False, CARRY_WAIT)
    carry_case(stim, rng, delay, "own_loss", False, True, None)


# COMMANDS AT THE CAPTURE EDGES
def race_setup(stim):
    gr.setup(stim, RACE_BYTES)
    stim.cmd_errors = 0
    stim.replays = 0


def queue_sector(stim, rng):
    """A lone live sector queued on an empty beat queue; returns its result and beat count.

    Sector beat k is sampled at rising edge LEAD + 1 + k after the edge at
    which WQ returns, and enters the front end one clock later.
    """
    stim.add("WQ", 0)
    written = gr.sector(stim, rng, RACE_BYTES)
    [(result, _)] = gr.live(stim, written)
    return result, len(written.codes)


def finish_case(stim, state, tag):
    stim.wait_sectors()
    gr.check_all(stim)
    gr.buffer_is(stim, state, tag)
    stim.read(gr.top.BUF_ERR, 0)


def test_release_at_capture_end(stim, rng):
    """A LOCK during a capture and a RELEASE around the clock the capture ends.

    A RELEASE before the end withdraws the LOCK, one after it unlocks the
    held sector, and one in the clock the capture ends applies to the sector
    that was being captured, so every case ends Held with no BUF_ERR. The
    capture ends in the clock its last beat enters the front end, one clock
    after the beat is sampled. The specification does not give the clock in
    which a command reaches the buffer. It only requires BUF_ERR to be set
    for the next read, which puts that clock within one of the clock that
    starts at the edge registering the write. Offset 0 aims that edge at
    the capture end, and the RELEASE is swept over nine offsets, -4 to +4,
    so that one of them reaches the buffer in the clock the capture ends
    and two more clocks lie on either side of it. A control case without
    the RELEASE ends Locked, which shows that the LOCK was accepted.
    """
    race_setup(stim)
    stim.note("control: LOCK during the capture, no RELEASE")
    result, beats = queue_sector(stim, rng)
    lock_at = gr.LEAD + beats // 2
    stim.wait(lock_at)
    gr.command(stim, gr.LOCK, result.tag)
    finish_case(stim, gr.LOCKED, result.tag)
    gr.command(stim, gr.RELEASE, result.tag)
    gr.buffer_is(stim, gr.HELD, result.tag)

    for offset in SWEEP:
        stim.note(f"RELEASE written to reach the buffer {offset:+d} clocks from the capture end")
        result, beats = queue_sector(stim, rng)
        end = gr.LEAD + beats + 1  # edges after WQ
        lock_at = gr.LEAD + beats // 2
        stim.wait(lock_at)
        gr.command(stim, gr.LOCK, result.tag)
        gr.buffer_is(stim, gr.CAPTURING)
        release = end + offset - lock_at - 2 * WRITE_CLOCKS - READ_CLOCKS
        if release <= 0:
            raise cm.ModelError("release_at_capture_end: the LOCK comes too late")
        stim.wait(release)
        gr.command(stim, gr.RELEASE, result.tag)
        finish_case(stim, gr.HELD, result.tag)

        # A case that fails by ending Locked would keep the next sector out
        # of the buffer, so the buffer is released again and its errors
        # cleared. On a Held buffer this RELEASE changes nothing.
        gr.command(stim, gr.RELEASE, result.tag)
        stim.write(gr.top.BUF_ERR, 0xF)
        stim.write(gr.top.IRQ_STATUS, gr.top.IRQ_ALL)


def test_lock_at_capture_start(stim, rng):
    """A LOCK of the held sector around the clock the next capture starts.

    The capture starts in the clock the sector's first beat enters the
    front end. A LOCK before it locks the held sector, so the sector is not
    captured, one after it locks the held sector and discards the capture,
    and one in that clock applies to the held sector as before the capture.
    Every case ends Locked with the held sector's tag and no BUF_ERR, and a
    LOCK of the new sector's tag is rejected. The LOCK is swept over nine
    offsets around the capture start, as the RELEASE of
    release_at_capture_end is around the capture end.
    """
    race_setup(stim)
    stim.note("the sector to hold")
    held, _ = queue_sector(stim, rng)
    stim.wait_sectors()
    gr.check_all(stim)
    gr.buffer_is(stim, gr.HELD, held.tag)

    for offset in SWEEP:
        stim.note(f"LOCK written to reach the buffer {offset:+d} clocks from the capture start")
        result, _ = queue_sector(stim, rng)
        start = gr.LEAD + 2  # edges after WQ
        stim.wait(start + offset - WRITE_CLOCKS)
        gr.command(stim, gr.LOCK, held.tag)
        finish_case(stim, gr.LOCKED, held.tag)
        gr.rejected(stim, gr.LOCK, result.tag, gr.ERR_TAG)
        gr.clear_errors(stim)
        stim.check_irq()
        gr.command(stim, gr.RELEASE, held.tag)
        gr.buffer_is(stim, gr.HELD, held.tag)


TESTS = {
    "buf_lol_carry": test_buf_lol_carry,
    "release_at_capture_end": test_release_at_capture_end,
    "lock_at_capture_start": test_lock_at_capture_start,
}


def register(space):
    """Add the replay-buffer race tests to gen_top's table."""
    space["TESTS"].update(TESTS)
