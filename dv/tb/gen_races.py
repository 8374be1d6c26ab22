import dataclasses

import numpy as np

import crb_model as cm
import fault_model as fm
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
    after the beat is sampled. A command reaches the buffer in the clock
    after the access phase of its write, which starts at the edge that
    registers the write. Offset 0 aims that edge at the capture end, and the
    RELEASE is swept over nine offsets, -4 to +4, so that it reaches the
    buffer from four clocks before to four clocks after the clock the
    capture ends. A control case without the RELEASE ends Locked, which
    shows that the LOCK was accepted.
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


# PRE-EMPTION, CANCEL AND SHADOW WRITES
PREEMPT_BYTES = 400
RERUN_BYTES = 200
RERUN_FE_GAIN = 0x0E0
DRAIN_BYTES = 150
CANCEL_WITHDRAWN = (-3, -2, -1)  # access phases from the start clock
CANCEL_TOO_LATE = (1, 2)
SHADOW_SWEEP = range(-2, 3)
COMMITTED_BYTES = 120
LATE_BYTES = 90
GOOD_GAINS = (cm.reset_value("ALT_TR_GAIN_ACQ"), cm.reset_value("ALT_TR_GAIN_TRK"))
SHIFTS_ZERO = 0x0000
SPAN_OFF = 0x000


def write_in_clock(stim, offset):
    """Place the next write's access phase offset clocks from the first drained clock.

    WOFF n resumes in the clock n before the first drained clock that
    WDRAIN measured, the clock in which a gate queued next is high. A write
    then has its setup phase in that clock and its access phase in the
    next, and a wait of k clocks after WOFF 0 moves it k clocks later.
    """
    stim.add("WQ", 0)
    if offset <= 1:
        stim.add(f"WOFF {1 - offset:x}", 400)
    else:
        stim.add("WOFF 0", 400)
        stim.wait(offset - 1)


def drained_clock(stim, rng):
    """Time the first drained clock after a lone sector of DRAIN_BYTES."""
    top = gr.top
    top.set_bytes(stim, DRAIN_BYTES)
    top.commit_at_drain(stim, rng)


def wait_withdrawn(stim, withdrawn):
    """Wait for the live sector and 400 clocks more when its replay was
    withdrawn, or for the pass that ran."""
    if withdrawn:
        stim.wait_sectors()
        stim.wait(400)
    else:
        gr.wait_replays(stim)


def locked_idle(stim, tag):
    """The buffer Locked on tag, with no replay pending or running."""
    gr.buffer_is(stim, gr.LOCKED, tag)
    stim.read(gr.top.STATUS, 0, gr.STATUS_PENDING | gr.STATUS_REPLAYING)


def cut_pass(stim, rng, codes, tag, data):
    """A held pass of the locked sector cut by a live gate after its first decoder beat."""
    result = gr.model_pass(codes, tag, stim.active)
    gr.check_frame(result.frame, data, "cut pass")
    gr.expect_beats(stim, result.frame, tag, True)
    stim.add("XABORT 1")
    gr.command(stim, gr.REPLAY, tag)
    stim.add("WRPL 4000", 200)
    stim.wait(30)
    gr.live_late(stim, gr.sector(stim, rng, PREEMPT_BYTES, preamble=128), 6, emit_lead=False)


def abort_posted(stim, tag):
    stim.counts["sectors"] += 1
    stim.poll(gr.top.SECT_STATUS, tag | cm.SECT_REPLAY | cm.SECT_ABORT,
              0xFF | cm.SECT_REPLAY | cm.SECT_ABORT, 400)
    gr.buffer_is(stim, gr.LOCKED, tag, pending=True)


def commit_rerun_settings(stim):
    top = gr.top
    stim.write(top.SECTOR_BYTES, RERUN_BYTES)
    stim.write(cm.ALT_FE_GAIN, RERUN_FE_GAIN)
    stim.write(top.COMMIT, 1)
    stim.read(top.COMMIT, 1)


def rerun_case(stim, rng, name, after_abort):
    top = gr.top
    gr.setup(stim, PREEMPT_BYTES)
    stim.write(cm.ALT_FE_GAIN, cm.reset_value("ALT_FE_GAIN"))
    stim.commit()
    stim.note(f"{name}: a held pass cut by a live gate, a COMMIT before its rerun")
    first = gr.sector(stim, rng, PREEMPT_BYTES)
    [(captured, codes)] = gr.live(stim, first)
    stim.wait_sectors()
    gr.check_all(stim)
    cut_pass(stim, rng, codes, captured.tag, first.data)
    stim.wait(8)
    if after_abort:
        abort_posted(stim, captured.tag)
        commit_rerun_settings(stim)
    else:
        commit_rerun_settings(stim)
        stim.read(top.SECT_STATUS, 0, cm.SECT_ABORT)
        abort_posted(stim, captured.tag)
    stim.read(top.STATUS, 0x1, 0x1)
    stim.active = dataclasses.replace(stim.shadow)

    # The rerun waits for the live sector to drain and for the commit
    stim.note(f"{name}: the rerun has the committed length and gain")
    gr.replay_pass(stim, codes, captured.tag, first.data[:RERUN_BYTES])
    gr.wait_replays(stim)
    stim.add("XABORTCHK")
    stim.add("XCOMMIT")
    stim.read(top.COMMIT, 0)
    gr.buffer_is(stim, gr.LOCKED, captured.tag)
    gr.check_all(stim)
    gr.command(stim, gr.RELEASE, captured.tag)


def retimed_rerun_case(stim, rng):
    """A retimed pass cut by a live gate, with the held mode committed before its rerun."""
    top = gr.top
    stim.write(cm.ALT_FE_GAIN, cm.reset_value("ALT_FE_GAIN"))
    delay = gr.judged_pass_setup(stim, cm.TR_MODE_RETIMED)
    channel = gl.Channel(phase=0.5, ppm=200.0, seed=int(rng.integers(1, 1 << 30)))
    data, sector_bits = gr.closed_sector(stim, rng, "rerun_mode_capture", channel)
    tag = stim.take_tag()
    stim.note("mode: a retimed pass cut by a live gate, the held mode committed before its rerun")
    gr.live_closed(stim, data, tag, sector_bits, delay)
    stim.add("XWCLR")
    gr.expect_written(stim, data, tag, True, gr.CLEAN)
    stim.add("XABORT 1")
    gr.command(stim, gr.REPLAY, tag)
    stim.add("WRPL 6000", 600)
    stim.wait(30)
    live_data, live_bits = gr.closed_sector(
        stim, rng, "rerun_mode_live", gl.Channel(phase=-0.25, ppm=-150.0,
                                                 seed=int(rng.integers(1, 1 << 30))))
    live_tag = stim.take_tag()
    gr.expect_written(stim, live_data, live_tag, False, gr.CLEAN)
    stim.add(f"I {gr.LEAD:x}", gr.LEAD)
    gl.emit_sector(stim, live_bits, delay)
    stim.add("I 28", 40)
    stim.wait(40)
    stim.write(cm.ALT_TR_MODE, cm.TR_MODE_HELD)
    stim.write(top.COMMIT, 1)
    stim.read(top.COMMIT, 1)
    stim.poll(top.SECT_STATUS, tag | cm.SECT_REPLAY | cm.SECT_RETIMED | cm.SECT_ABORT,
              0xFF | cm.SECT_REPLAY | cm.SECT_RETIMED | cm.SECT_ABORT, 400)
    stim.active = dataclasses.replace(stim.shadow)
    gr.expect_written(stim, data, tag, True, gr.CLEAN)
    stim.add("WXW 16000", 16000)
    stim.add("XABORTCHK")
    stim.add("XCOMMIT")
    stim.add("XWCHK 0 0 0")
    stim.poll(top.SECT_STATUS, tag | cm.SECT_REPLAY,
              0xFF | cm.SECT_REPLAY | cm.SECT_RETIMED | cm.SECT_ABORT)
    stim.replays += 1
    stim.read(top.CNT_REPLAY, stim.replays)
    stim.add("XLIVE 1")


def test_commit_between_preempt_rerun(stim, rng):
    """A COMMIT between the pre-emption of a replay pass and its rerun.

    The rerun takes the settings active when it starts again, and a commit
    that is pending then is applied first, so the rerun has the committed
    SECTOR_BYTES and ALT_FE_GAIN. The COMMIT is written once while the cut
    pass still runs (its aborted status not yet posted) and once after that
    status, with the rerun pending. Both are written while the live sector
    that cut the pass is in flight. A closed-loop case then cuts a retimed
    pass and commits the held mode, so the rerun runs held.
    """
    rerun_case(stim, rng, "before the abort status", False)
    rerun_case(stim, rng, "after the abort status", True)
    retimed_rerun_case(stim, rng)


def test_cancel_at_pending_start(stim, rng):
    """A CANCEL around the clock a pending replay would start.

    The REPLAY is written during the capture, so the pass would start in
    the first drained clock after the sector, which WDRAIN measures and in
    which a live gate holds it off (replay_gate_at_start). A CANCEL that
    reaches the buffer in that clock or before withdraws the replay, which
    never starts, and the buffer stays Locked. One that reaches it later
    finds the pass running and has no effect. A command reaches the buffer
    in the clock after its access phase, so an access phase one to three
    clocks before the start clock withdraws the replay, and one or two
    clocks after it is too late. The access phase in the start clock is
    played by command_clock.
    """
    gr.setup(stim, DRAIN_BYTES)
    stim.note("time the first drained clock")
    gr.live(stim, gr.sector(stim, rng, DRAIN_BYTES))
    stim.add("WQ", 0)
    stim.add("WDRAIN 2000", 400)
    stim.wait_sectors()
    gr.check_all(stim)
    starts = 0

    for offset in CANCEL_WITHDRAWN + CANCEL_TOO_LATE:
        withdrawn = offset < 0
        stim.note(f"CANCEL access phase {offset:+d} clocks from the start clock, "
                  f"{'withdrawn' if withdrawn else 'too late'}")
        first = gr.sector(stim, rng, DRAIN_BYTES)
        [(captured, codes)] = gr.live(stim, first)
        if not withdrawn:
            gr.replay_pass(stim, codes, captured.tag, first.data)
            starts += 1
        stim.wait(40)
        gr.command(stim, gr.REPLAY, captured.tag)
        write_in_clock(stim, offset)
        gr.command(stim, gr.CANCEL, captured.tag)
        stim.read(gr.top.BUF_ERR, 0)
        wait_withdrawn(stim, withdrawn)
        stim.add(f"XSTARTS {starts:x}")
        locked_idle(stim, captured.tag)
        gr.check_all(stim)
        gr.command(stim, gr.RELEASE, captured.tag)
        gr.buffer_is(stim, gr.HELD, captured.tag)


def pass_with_mode(stim, data, tag, retimed, writes=()):
    """A replay of the locked sector, the writes made while it runs."""
    stim.add("XWCLR")
    gr.expect_written(stim, data, tag, True, gr.CLEAN)
    gr.command(stim, gr.REPLAY, tag)
    stim.add("WRPL 6000", 600)
    for addr, value in writes:
        stim.write(addr, value)
    for addr, value in writes:
        stim.read(addr, value)
    stim.read(gr.top.STATUS, gr.STATUS_REPLAYING, gr.STATUS_REPLAYING)
    stim.add("WXW 12000", 12000)
    stim.add("XWCHK 0 0 0")
    stim.poll(gr.top.SECT_STATUS, tag | cm.SECT_REPLAY | (cm.SECT_RETIMED if retimed else 0),
              0xFF | cm.SECT_REPLAY | cm.SECT_RETIMED | cm.SECT_ABORT)


def test_alt_write_during_pass(stim, rng):
    """Writes to the pass's timing and span settings with the gate high and during a pass.

    They change the shadow copy only, so the sector or pass in flight and
    every pass after it keep the active values until a COMMIT. The pass
    mode shows in SECT_STATUS.RETIMED, and every pass must deliver every
    bit of a clean 200 ppm capture. The gains are written with shifts of 0
    and ALT_SPAN with the spans off. Their effect on a running pass is not
    observed apart from that data check, and a clean capture records no
    span, so they are checked by their readback and that check only.
    """
    delay = gr.judged_pass_setup(stim, cm.TR_MODE_RETIMED)
    held_values = ((cm.ALT_TR_MODE, cm.TR_MODE_HELD), (cm.ALT_TR_GAIN_ACQ, SHIFTS_ZERO),
                   (cm.ALT_TR_GAIN_TRK, SHIFTS_ZERO), (cm.ALT_SPAN, SPAN_OFF))
    retimed_values = ((cm.ALT_TR_MODE, cm.TR_MODE_RETIMED), (cm.ALT_TR_GAIN_ACQ, GOOD_GAINS[0]),
                      (cm.ALT_TR_GAIN_TRK, GOOD_GAINS[1]),
                      (cm.ALT_SPAN, cm.reset_value("ALT_SPAN")))
    channel = gl.Channel(phase=0.5, ppm=200.0, seed=int(rng.integers(1, 1 << 30)))
    data, sector_bits = gr.closed_sector(stim, rng, "alt_write_capture", channel)
    tag = stim.take_tag()

    # Writes with the read gate high
    stim.note("held mode, zero shifts and spans off written during the capture")
    stim.add("XWCLR")
    gr.expect_written(stim, data, tag, False, gr.CLEAN)
    gr.play_closed(stim, sector_bits, delay)
    stim.wait(400)
    stim.read(gr.top.STATUS, 0x4, 0x5)
    for addr, value in held_values:
        stim.write(addr, value)
    for addr, value in held_values:
        stim.read(addr, value)
    stim.add("WXW 8000", 8000)
    stim.add("XWCHK 0 0 0")
    gr.command(stim, gr.LOCK, tag)

    stim.note("the next pass is retimed with the active gains")
    pass_with_mode(stim, data, tag, True)

    # Writes during a retimed pass
    stim.note("the same writes during a retimed pass, which stays retimed")
    for addr, value in retimed_values:
        stim.write(addr, value)
    pass_with_mode(stim, data, tag, True, held_values)
    stim.note("without a COMMIT the next pass is still retimed")
    pass_with_mode(stim, data, tag, True)

    # Writes during a held pass
    stim.commit()
    stim.note("after the COMMIT the pass runs held")
    pass_with_mode(stim, data, tag, False, retimed_values)
    stim.note("without a COMMIT the next pass is still held")
    pass_with_mode(stim, data, tag, False)
    stim.commit()
    stim.note("after the COMMIT the pass is retimed again")
    pass_with_mode(stim, data, tag, True)
    stim.read(gr.top.CNT_REPLAY, 6)
    stim.add("XLIVE 1")


def test_shadow_write_at_commit(stim, rng):
    """A shadow write swept across the clock a pending commit is applied.

    A COMMIT with SECTOR_BYTES at COMMITTED_BYTES is written during a
    sector and copied in the first drained clock after it, which WDRAIN
    measures. A second write, of LATE_BYTES, has its access phase from two
    clocks before to two clocks after that clock. Writes complete with no
    wait state, so a write is in the shadow from the end of its access
    phase. One in an earlier clock is copied, and the next sector has
    LATE_BYTES. One in the clock of the copy or later is not, the next
    sector has COMMITTED_BYTES, and the value reaches the active set with
    the next COMMIT.
    """
    stim.quiet_faults()
    drained_clock(stim, rng)
    top = gr.top
    for offset in SHADOW_SWEEP:
        copied = offset < 0
        stim.note(f"SECTOR_BYTES access phase {offset:+d} clocks from the commit, "
                  f"{'copied' if copied else 'not copied'}")
        stim.segment([top.make_sector(rng, top.random_data(rng, DRAIN_BYTES))])
        stim.wait(40)
        stim.write(top.SECTOR_BYTES, COMMITTED_BYTES)
        stim.write(top.COMMIT, 1)
        stim.read(top.COMMIT, 1)
        committed = dataclasses.replace(stim.shadow)
        write_in_clock(stim, offset)
        stim.write(top.SECTOR_BYTES, LATE_BYTES)
        stim.wait_sectors()
        stim.read(top.COMMIT, 0)
        stim.read(top.SECTOR_BYTES, LATE_BYTES)
        stim.add("CHKAFTER")
        stim.check_status()
        stim.check_irq()
        stim.active = dataclasses.replace(stim.shadow) if copied else committed
        stim.note(f"the next sector has {LATE_BYTES if copied else COMMITTED_BYTES} bytes")
        top.one_sector(stim, top.make_sector(rng, top.random_data(rng, DRAIN_BYTES),
                                             check_data=False))
        stim.commit()
        stim.note(f"after the next COMMIT it has {LATE_BYTES}")
        top.one_sector(stim, top.make_sector(rng, top.random_data(rng, DRAIN_BYTES),
                                             check_data=False))
        stim.write(top.SECTOR_BYTES, DRAIN_BYTES)
        stim.commit()


# CLOSE OF A PASS CUT BEFORE ITS FIRST BEAT
BLANK_BYTES = 200
BLANK_DROP = 0x00010010  # T = 1, so a single low beat is a dropout
BLANK_FADE_BEATS = 12
BLANK_CUTS = (1, 3, 6)  # gate clocks after the pass start, ahead of its first beat
BLANK_LATE_PREAMBLE = 128
BLANK_LATE_DROP = 6
SECT_SYNC_MISS = 1 << 9
BLANK_ABORT_MASK = (0xFF | cm.SECT_REPLAY | cm.SECT_ABORT | SECT_SYNC_MISS | cm.SECT_FAULT
                    | SECT_KINDS | cm.SECT_SPAN_OVERFLOW | cm.SECT_RETIMED)


def blank_sector(rng, fade=False):
    """A sector of BLANK_BYTES, its last BLANK_FADE_BEATS beats at 5 % with fade."""
    data = gr.top.random_data(rng, BLANK_BYTES)
    if not fade:
        return gr.fault_sector(rng, data)
    symbols = len(gr.fault_sector(rng, data).codes) * cm.LANES
    return gr.fault_sector(rng, data, scale=(symbols - BLANK_FADE_BEATS * cm.LANES, symbols, 0.05))


def clean_live(stim, sector, what):
    result, faults = gr.live_faulty(stim, sector)
    if faults.kinds:
        raise cm.ModelError(f"preempt_blank_close: the {what} has a fault")
    gr.check_frame(result.frame, sector.data, what)


def replay_of(stim, codes, tag, spans):
    stim.live_spans = spans
    return gr.expect_faulty(stim, codes, tag, True)


def span_status(state, tag, spans, pending=False):
    value = state | tag << 8 | min(len(spans), cm.SPANS) << cm.BUF_SPAN_COUNT_LSB
    value |= cm.BUF_PENDING if pending else 0
    mask = (gr.BUF_STATE_MASK | cm.BUF_PENDING | gr.BUF_TAG_MASK | cm.BUF_SPAN_COUNT_MASK
            | cm.BUF_SPAN_OVERFLOW)
    return value, mask


def test_preempt_blank_close(stim, rng):
    """The close beat of a held pass cut by a live gate before its first beat.

    The one-beat close of such a pass carries zero codes and no full-scale
    flag, and no fault detector judges it. The dropout detector runs with
    T = 1, so a judged beat of zero codes would be a dropout, and the
    captured sector fades out over its last beats, so the interpolator's
    last samples before the cut are those of a dropout too. The REPLAY is
    written during a live sector and starts in the first drained clock
    after it, which WDRAIN measures, and the cutting gate is high 1, 3 or
    6 clocks later, before beat 0 of the pass enters the front end. The cut
    pass must post ABORT and REPLAY with no sync miss, fault kind, FAULT or
    span overflow, leave CNT_FAULT, CNT_REPLAY and the FAULT and
    REPLAY_DONE interrupts alone, give no decoder beat and no abort beat,
    and enter the front end as one beat of zero codes. The buffer keeps the
    capture's span count, and the rerun delivers the sector.
    """
    top = gr.top
    gr.fault_setup(stim, BLANK_BYTES, drop=BLANK_DROP)
    stim.cmd_errors = 0
    stim.replays = 0

    # A judged close beat would be a dropout
    zero = np.zeros((1, cm.LANES), dtype=np.int64)
    judged = fm.sector_faults(zero, zero[0], True, stim.active, stim.faults)
    if not judged.active[0, fm.DROP]:
        raise cm.ModelError("preempt_blank_close: a beat of zero codes is no dropout")

    stim.note("time the first drained clock after a clean sector")
    clean_live(stim, blank_sector(rng), "timing sector")
    stim.add("WQ", 0)
    stim.add("WDRAIN 2000", 400)
    stim.wait_sectors()
    gr.check_faulty(stim)

    stim.note(f"captured sector fading to 5 % over its last {BLANK_FADE_BEATS} beats")
    faded = blank_sector(rng, fade=True)
    result, faults = gr.live_faulty(stim, faded)
    tag = result.tag
    spans = list(faults.spans)
    if not faults.active[-1, fm.DROP] or not spans:
        raise cm.ModelError("preempt_blank_close: the fade is no dropout on the last beat")
    gr.data_check(result, faded.data, faults, "faded sector")
    stim.wait_sectors()
    gr.check_faulty(stim)
    # The dropout kind is in the reset FLT_AUTOLOCK, so the capture locks
    value, mask = span_status(gr.LOCKED, tag, spans)
    stim.read(top.BUF_STATUS, value, mask)

    stim.note("a complete pass, whose last samples are the dropout")
    replay_of(stim, faded.codes, tag, spans)
    gr.command(stim, gr.REPLAY, tag)
    gr.wait_replays(stim)
    gr.check_faulty(stim)

    for cut in BLANK_CUTS:
        stim.note(f"REPLAY during a live sector, the pass cut {cut} clocks after it starts")
        clean_live(stim, blank_sector(rng), "live sector")
        stim.wait(40)
        gr.command(stim, gr.REPLAY, tag)
        stim.add("WQ", 0)
        stim.add("WOFF 0", 400)
        stim.wait(cut)

        # Cutting sector, late after the gap that follows the close beat
        late = gr.fault_sector(rng, top.random_data(rng, BLANK_BYTES),
                               preamble=BLANK_LATE_PREAMBLE)
        late_tag = stim.take_tag()
        late_result, late_faults = gr.expect_faulty(stim, late.codes[BLANK_LATE_DROP:], late_tag,
                                                    False, late=True)
        if late_faults.kinds:
            raise cm.ModelError("preempt_blank_close: the late sector has a fault")
        gr.check_frame(late_result.frame, late.data, "late sector")
        stim.counts["late"] += 1
        stim.irq |= top.IRQ_LATE_START
        gr.emit_beats(stim, late.codes, 1)
        gr.zero_beats(stim, 12)

        # Status of the cut pass
        stim.counts["sectors"] += 1
        stim.poll(top.SECT_STATUS, tag | cm.SECT_REPLAY | cm.SECT_ABORT, BLANK_ABORT_MASK, 400)
        stim.add("XBLANK")
        stim.read(top.CNT_FAULT, stim.fault_count)
        stim.read(top.CNT_REPLAY, stim.replays)
        stim.read(top.IRQ_STATUS, 0, gr.IRQ_FAULT | gr.IRQ_REPLAY_DONE)
        value, mask = span_status(gr.LOCKED, tag, spans, pending=True)
        stim.read(top.BUF_STATUS, value, mask)

        stim.note("the rerun delivers the sector")
        rerun, rerun_faults = replay_of(stim, faded.codes, tag, spans)
        gr.data_check(rerun, faded.data, rerun_faults, "rerun")
        gr.wait_replays(stim)
        gr.check_faulty(stim)
        stim.read(top.CNT_LATE_START, stim.counts["late"])
        value, mask = span_status(gr.LOCKED, tag, spans)
        stim.read(top.BUF_STATUS, value, mask)
        stim.read(top.BUF_ERR, 0)
    stim.add(f"XSTARTS {1 + 2 * len(BLANK_CUTS):x}")


TESTS = {
    "buf_lol_carry": test_buf_lol_carry,
    "release_at_capture_end": test_release_at_capture_end,
    "lock_at_capture_start": test_lock_at_capture_start,
    "commit_between_preempt_rerun": test_commit_between_preempt_rerun,
    "cancel_at_pending_start": test_cancel_at_pending_start,
    "alt_write_during_pass": test_alt_write_during_pass,
    "shadow_write_at_commit": test_shadow_write_at_commit,
    "preempt_blank_close": test_preempt_blank_close,
}


def register(space):
    """Add the replay-buffer race tests to gen_top's table."""
    space["TESTS"].update(TESTS)
