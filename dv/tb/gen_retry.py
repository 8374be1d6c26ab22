import dataclasses
import types

import numpy as np

import channel as ch
import crb_model as cm
from crb_model import (
    ALT_FE_GAIN, ALT_FE_OFFSET, ALT_FLT_TA, ALT_FLT_TA_COMP, ALT_SYNC_TOL, FLT_AUTOLOCK, FLT_DROP,
    FLT_LOL, FLT_MASK, FLT_SAT, FLT_TA, FLT_TA_COMP,
)
import fault_model as fm

# gen_top's namespace, filled by register()
top = types.SimpleNamespace()
top_space = {}

# BUFFER COMMANDS, STATES AND ERRORS
LOCK = 1
REPLAY = 2
RELEASE = 3
CANCEL = 4
EMPTY = 0
CAPTURING = 1
HELD = 2
LOCKED = 3
REPLAYING = 4
INVALID = 5
ERR_TAG = 0x1
ERR_BUSY = 0x2
ERR_OVERFLOW = 0x4
ERR_CANCELLED = 0x8
STATUS_PENDING = 1 << 3
STATUS_REPLAYING = 1 << 4
IRQ_CMD_ERROR = 1 << 5
IRQ_OVERFLOW = 1 << 6
IRQ_REPLAY_DONE = 1 << 7
BUF_STATE_MASK = 0x7
BUF_TAG_MASK = 0xFF00
QUIET = dict(cm.QUIET_FAULTS)  # quiet setting by offset
CAPTURE_EN = 0x1
AUTO_RETRY = 0x2
AUTO_RELEASE = 0x4
LEAD = 10  # idle clocks ahead of a segment
CLOSED_IDLE = 40  # idle beats after a closed-loop sector
BUFFER_BEATS = 5120


# BUFFER HELPERS
def command(stim, op, tag):
    stim.write(top.BUF_CMD, (op & 0x7) | ((tag & 0xFF) << 8))


def rejected(stim, op, tag, error):
    """A command that must be rejected, with its error bit and interrupt."""
    command(stim, op, tag)
    stim.cmd_errors += 1
    stim.irq |= IRQ_CMD_ERROR
    stim.read(top.BUF_ERR, error, error)
    stim.read(top.CNT_CMD_ERR, stim.cmd_errors)


def clear_errors(stim):
    stim.write(top.BUF_ERR, 0xF)
    stim.read(top.BUF_ERR, 0)


def buffer_is(stim, state, tag=None, pending=False):
    mask = BUF_STATE_MASK | cm.BUF_PENDING | (BUF_TAG_MASK if tag is not None else 0)
    value = state | (cm.BUF_PENDING if pending else 0) | ((tag or 0) << 8)
    stim.read(top.BUF_STATUS, value, mask)


def setup(stim, count, ctrl=CAPTURE_EN):
    # Replay passes judge asperities by ALT_FLT_TA, which the main-path quiet
    # settings leave at its reset value, so it is quieted here too.
    stim.write(ALT_FLT_TA, QUIET[ALT_FLT_TA])
    stim.quiet_faults()
    stim.write(cm.ALT_TR_MODE, cm.TR_MODE_HELD)
    stim.shadow.alt_tr_mode = cm.TR_MODE_HELD
    stim.write(top.CTRL, ctrl)
    top.set_bytes(stim, count)
    if not hasattr(stim, "cmd_errors"):
        stim.cmd_errors = 0
        stim.replays = 0


def stream_codes(parts, lead=LEAD):
    """The beats of a segment as gen_top lays them out."""
    codes = [np.zeros((lead, cm.LANES), dtype=np.int64)]
    for part in parts:
        if isinstance(part, top.Sector):
            codes.append(part.codes)
        elif part[0] == "low":
            codes.append(np.zeros((part[1], cm.LANES), dtype=np.int64))
        else:
            codes.append(np.asarray(part[1], dtype=np.int64))
    return np.concatenate(codes)


def live(stim, parts, emit_lead=True):
    """Play live sectors; returns the model results and their captured beats."""
    if isinstance(parts, top.Sector):
        parts = [parts]
    results, _ = stim.segment(parts, emit_lead=emit_lead)
    codes = stream_codes(parts)
    return [(result, codes[result.first_beat : result.last_beat + 1]) for result in results]


def expect_beats(stim, frame, tag, replay):
    for k in range(len(frame.first)):
        nrz = int(ch.bits_to_bytes(frame.nrz[k])[0])
        erasure = int(ch.bits_to_bytes(frame.erasure[k])[0])
        flags = int(frame.first[k]) | int(frame.last[k]) << 1 | int(replay) << 2
        stim.add(f"E {nrz:02x} {erasure:02x} {flags:x} {tag:02x}")


def lone_stream(codes):
    """One sector's codes between 12 idle beats either side, with its valid, sos and eos."""
    count = len(codes)
    idle = np.zeros((12, cm.LANES), dtype=np.int64)
    stream = np.concatenate((idle, codes, idle))
    valid = np.zeros(len(stream), dtype=np.int64)
    valid[12 : 12 + count] = 1
    sos = np.zeros_like(valid)
    eos = np.zeros_like(valid)
    sos[12] = 1
    eos[11 + count] = 1
    return stream, valid, sos, eos


def model_pass(codes, tag, settings, replay=True, late=False):
    """Model result of one sector fed to the front end as a lone stream."""
    stream, valid, sos, eos = lone_stream(codes)
    sb = cm.sb_pack(valid, sos, eos, int(replay), 0, tag * valid, int(late) * valid)
    results, _ = cm.main_path(stream, sb, settings)
    return results[0]


def replay_pass(stim, codes, tag, written=None):
    """Expected beats and status of one complete held replay pass."""
    result = model_pass(codes, tag, stim.active)
    if written is not None:
        check_frame(result.frame, written, "replay")
    expect_beats(stim, result.frame, tag, True)
    stim.count(result)
    status, frame = stim.last_status
    stim.last_status = (status | cm.SECT_REPLAY, frame)
    stim.irq |= IRQ_REPLAY_DONE
    stim.replays += 1
    return result


def check_frame(frame, data, what):
    """The model must deliver the written data, so the case tests what it says."""
    bits = ch.bytes_to_bits(data)
    if (not frame.found or frame.delivered_bits != len(bits)
            or not np.array_equal(frame.nrz.reshape(-1)[: len(bits)], bits)
            or frame.erasure.reshape(-1)[: len(bits)].any()):
        raise cm.ModelError(f"{what}: the model does not deliver the written data")


def live_late(stim, sector, drop, emit_lead=True):
    """A live sector whose first drop beats fall inside the gap after a replay."""
    tag = stim.take_tag()
    result = model_pass(sector.codes[drop:], tag, stim.active, replay=False, late=True)
    check_frame(result.frame, sector.data, "late live sector")
    expect_beats(stim, result.frame, tag, False)
    stim.count(result)
    stim.counts["late"] += 1
    stim.irq |= top.IRQ_LATE_START
    if emit_lead:
        stim.add(f"I {LEAD:x}", LEAD)
    emit_beats(stim, sector.codes, 1)
    stim.add("I c", 12)
    return result


def wait_replays(stim, timeout=20000):
    stim.wait_sectors(timeout)
    stim.poll(top.CNT_REPLAY, stim.replays, top.ALL, 2000)


def check_all(stim, irq_mask=0, position=True):
    if position:
        stim.check_status()
    else:
        # The sync position of a sector whose dropped beats are not known
        # ahead is left out.
        status, frame = stim.last_status
        stim.read(top.SECT_STATUS, status, top.ALL & ~top.SECT_LOCKED)
        stim.read(top.SECT_BYTES, len(frame.first))
        stim.read(top.CNT_SECTORS, stim.counts["sectors"])
        stim.read(top.CNT_SYNC_MISS, stim.counts["miss"])
        stim.read(top.CNT_LATE_START, stim.counts["late"])
        stim.read(top.CNT_FAULT, 0)
        stim.read(top.STATUS, (stim.next_tag << 8) | 0x2, 0xFF1F)
    stim.read(top.CNT_REPLAY, stim.replays)
    stim.read(top.CNT_CMD_ERR, stim.cmd_errors)
    stim.check_irq(irq_mask)


def sector(stim, rng, count, **kwargs):
    return top.make_sector(rng, top.random_data(rng, count), **kwargs)


# TESTS
def test_replay_stale_tag(stim, rng):
    setup(stim, 120)
    stim.note("empty buffer: LOCK and REPLAY of any tag are rejected")
    buffer_is(stim, EMPTY)
    rejected(stim, LOCK, 0, ERR_TAG)
    rejected(stim, REPLAY, 0, ERR_TAG)
    buffer_is(stim, EMPTY)
    clear_errors(stim)

    stim.note("A and B at the minimum gap: B overwrites A")
    first = sector(stim, rng, 120)
    second = sector(stim, rng, 120)
    (a, _), (b, b_codes) = live(stim, [first, ("low", 7), second])
    stim.wait_sectors()
    check_all(stim)
    buffer_is(stim, HELD, b.tag)

    stim.note("REPLAY and LOCK with A's tag are rejected")
    rejected(stim, REPLAY, a.tag, ERR_TAG)
    rejected(stim, LOCK, a.tag, ERR_TAG)
    rejected(stim, REPLAY, (b.tag + 5) % cm.TAG_MOD, ERR_TAG)
    buffer_is(stim, HELD, b.tag)
    stim.read(top.STATUS, 0, STATUS_PENDING | STATUS_REPLAYING)
    clear_errors(stim)

    stim.note("REPLAY with B's tag replays B")
    replay_pass(stim, b_codes, b.tag, second.data)
    command(stim, REPLAY, b.tag)
    stim.read(top.BUF_ERR, 0)
    wait_replays(stim)
    buffer_is(stim, LOCKED, b.tag)
    check_all(stim)


def test_replay_lock_capture(stim, rng):
    setup(stim, 200)
    stim.note("LOCK with the tag of the sector being captured")
    first = sector(stim, rng, 200)
    [(a, a_codes)] = live(stim, first)
    stim.wait(60)
    buffer_is(stim, CAPTURING)
    command(stim, LOCK, a.tag)
    stim.read(top.BUF_ERR, 0)
    stim.wait_sectors()
    check_all(stim)
    buffer_is(stim, LOCKED, a.tag)

    stim.note("the next sector runs live and leaves the locked one alone")
    second = sector(stim, rng, 200)
    [(b, _)] = live(stim, second)
    stim.wait_sectors()
    check_all(stim)
    buffer_is(stim, LOCKED, a.tag)
    rejected(stim, LOCK, b.tag, ERR_TAG)
    clear_errors(stim)

    stim.note("REPLAY delivers the locked sector")
    replay_pass(stim, a_codes, a.tag, first.data)
    command(stim, REPLAY, a.tag)
    wait_replays(stim)
    buffer_is(stim, LOCKED, a.tag)
    check_all(stim)

    stim.note("RELEASE, then a new sector is captured")
    command(stim, RELEASE, a.tag)
    buffer_is(stim, HELD, a.tag)
    [(c, _)] = live(stim, sector(stim, rng, 200))
    stim.wait_sectors()
    buffer_is(stim, HELD, c.tag)
    check_all(stim)


def test_replay_pass(stim, rng):
    setup(stim, 300)
    stim.note("REPLAY after the capture, with alternate gain and offset")
    stim.write(ALT_FE_GAIN, 0x0E0)
    stim.write(ALT_FE_OFFSET, 6)
    stim.commit()
    first = sector(stim, rng, 300)
    [(a, a_codes)] = live(stim, first)
    stim.wait_sectors()
    check_all(stim)
    buffer_is(stim, HELD, a.tag)
    replay_pass(stim, a_codes, a.tag, first.data)
    command(stim, REPLAY, a.tag)
    wait_replays(stim)
    buffer_is(stim, LOCKED, a.tag)
    check_all(stim)

    stim.note("REPLAY during the capture runs once the capture is complete")
    command(stim, RELEASE, a.tag)
    second = sector(stim, rng, 300)
    [(b, b_codes)] = live(stim, second)
    stim.wait(60)
    command(stim, REPLAY, b.tag)
    stim.read(top.BUF_ERR, 0)
    buffer_is(stim, CAPTURING, pending=True)
    stim.read(top.STATUS, STATUS_PENDING, STATUS_PENDING | STATUS_REPLAYING)
    replay_pass(stim, b_codes, b.tag, second.data)
    wait_replays(stim)
    buffer_is(stim, LOCKED, b.tag)
    check_all(stim)


def test_replay_busy_release(stim, rng):
    setup(stim, 400)
    stim.note("RELEASE and REPLAY while a replay is pending")
    first = sector(stim, rng, 400)
    [(a, a_codes)] = live(stim, first)
    stim.wait(60)
    command(stim, REPLAY, a.tag)
    rejected(stim, RELEASE, a.tag, ERR_BUSY)
    rejected(stim, REPLAY, a.tag, ERR_BUSY)
    clear_errors(stim)
    replay_pass(stim, a_codes, a.tag, first.data)

    stim.note("RELEASE and REPLAY while the replay runs")
    stim.poll(top.STATUS, STATUS_REPLAYING, STATUS_REPLAYING, 4000)
    buffer_is(stim, REPLAYING, a.tag)
    rejected(stim, RELEASE, a.tag, ERR_BUSY)
    rejected(stim, REPLAY, a.tag, ERR_BUSY)
    clear_errors(stim)
    wait_replays(stim)
    buffer_is(stim, LOCKED, a.tag)
    check_all(stim)

    stim.note("CANCEL with nothing pending has no effect, RELEASE frees the buffer")
    command(stim, CANCEL, a.tag)
    buffer_is(stim, LOCKED, a.tag)
    command(stim, RELEASE, a.tag)
    buffer_is(stim, HELD, a.tag)
    stim.read(top.BUF_ERR, 0)

    stim.note("CANCEL of a pending replay, then RELEASE")
    second = sector(stim, rng, 400)
    [(b, _)] = live(stim, second)
    stim.wait(60)
    command(stim, REPLAY, b.tag)
    stim.read(top.STATUS, STATUS_PENDING, STATUS_PENDING)
    command(stim, CANCEL, b.tag)
    stim.read(top.STATUS, 0, STATUS_PENDING)
    stim.wait_sectors()
    stim.wait(3000)
    stim.add("XSTARTS 1")
    buffer_is(stim, LOCKED, b.tag)
    command(stim, RELEASE, b.tag)
    buffer_is(stim, HELD, b.tag)
    [(c, _)] = live(stim, sector(stim, rng, 400))
    stim.wait_sectors()
    buffer_is(stim, HELD, c.tag)
    stim.read(top.BUF_ERR, 0)
    check_all(stim)


def test_replay_overflow(stim, rng):
    setup(stim, 4096)
    stim.note("read gate held past 5,120 beats, REPLAY and LOCK accepted during the capture")
    pad = cm.LANES * (BUFFER_BEATS - 4096 - 12 + 60)
    long_sector = sector(stim, rng, 4096, preamble=64, pad=pad)
    if len(long_sector.codes) <= BUFFER_BEATS:
        raise cm.ModelError("replay_overflow: the sector fits the buffer")
    [(a, _)] = live(stim, long_sector)
    stim.wait(400)
    command(stim, REPLAY, a.tag)
    command(stim, LOCK, a.tag)
    stim.read(top.BUF_ERR, 0)
    stim.read(top.STATUS, STATUS_PENDING, STATUS_PENDING)
    stim.wait_sectors(40000)
    stim.irq |= IRQ_OVERFLOW
    stim.read(top.BUF_ERR, ERR_OVERFLOW | ERR_CANCELLED)
    buffer_is(stim, INVALID)
    stim.read(top.STATUS, 0, STATUS_PENDING | STATUS_REPLAYING)
    stim.wait(3000)
    stim.add("XSTARTS 0")
    check_all(stim)
    clear_errors(stim)

    stim.note("an overflow with no command reports OVERFLOW alone")
    [(b, _)] = live(stim, sector(stim, rng, 4096, preamble=64, pad=pad))
    stim.wait_sectors(40000)
    stim.irq |= IRQ_OVERFLOW
    stim.read(top.BUF_ERR, ERR_OVERFLOW)
    buffer_is(stim, INVALID)
    check_all(stim)
    clear_errors(stim)

    stim.note("the next sector that fits is captured")
    top.set_bytes(stim, 200)
    [(c, _)] = live(stim, sector(stim, rng, 200))
    stim.wait_sectors()
    buffer_is(stim, HELD, c.tag)
    check_all(stim)


def test_replay_gap(stim, rng):
    setup(stim, 150)
    stim.note("a live sector, which also times the gate to the front end")
    first = sector(stim, rng, 150)
    [(a, a_codes)] = live(stim, first)
    stim.wait_sectors()
    check_all(stim)

    stim.note("a live gate that reaches the front end exactly 8 clocks after the replay")
    replay_pass(stim, a_codes, a.tag, first.data)
    command(stim, REPLAY, a.tag)
    stim.add("WRPLSTART 1 1000", 200)
    stim.add(f"WGAP {len(a_codes):x} 8", 400)
    second = sector(stim, rng, 150)
    [(b, b_codes)] = live(stim, second, emit_lead=False)
    if b.late:
        raise cm.ModelError("replay_gap: the model starts the sector late")
    wait_replays(stim)
    stim.add("XGAP 8")
    check_all(stim)

    stim.note("a live gate that rises 5 clocks inside the gap after a replay")
    command(stim, RELEASE, a.tag)
    third = sector(stim, rng, 150)
    [(c, c_codes)] = live(stim, third)
    stim.wait_sectors()
    buffer_is(stim, HELD, c.tag)
    replay_pass(stim, c_codes, c.tag, third.data)
    command(stim, REPLAY, c.tag)
    stim.add("WRPLSTART 2 1000", 200)
    stim.add(f"WGAP {len(c_codes):x} 3", 400)
    live_late(stim, sector(stim, rng, 150), 5, emit_lead=False)
    wait_replays(stim)
    stim.add("XGAP 8")
    check_all(stim)


def test_replay_preempt(stim, rng):
    setup(stim, 400)
    stim.note("a replay pre-empted by a live gate after its first decoder beat")
    first = sector(stim, rng, 400)
    [(a, a_codes)] = live(stim, first)
    stim.wait_sectors()
    check_all(stim)
    result = model_pass(a_codes, a.tag, stim.active)
    check_frame(result.frame, first.data, "replay")
    expect_beats(stim, result.frame, a.tag, True)
    stim.add("XABORT 1")
    command(stim, REPLAY, a.tag)
    stim.add("WRPL 4000", 200)
    stim.wait(30)

    # The live sector starts when the gap after the cut replay ends, so a few
    # of its preamble beats are dropped. Its data do not depend on how many.
    live_late(stim, sector(stim, rng, 400, preamble=128), 6, emit_lead=False)

    # Until its aborted status is posted the cut pass is running, not
    # pending, and a CANCEL does not withdraw its rerun. The last two reads
    # show that the window was met: the buffer has left Replaying and the
    # aborted status is not posted yet.
    stim.wait(8)
    stim.read(top.STATUS, 0, STATUS_PENDING)
    buffer_is(stim, LOCKED, a.tag)
    command(stim, CANCEL, a.tag)
    stim.read(top.SECT_STATUS, 0, cm.SECT_ABORT)

    # The cut pass posts a status of its own, counted in CNT_SECTORS.
    stim.counts["sectors"] += 1
    stim.poll(top.SECT_STATUS, a.tag | cm.SECT_REPLAY | cm.SECT_ABORT,
              0xFF | cm.SECT_REPLAY | cm.SECT_ABORT, 400)
    buffer_is(stim, LOCKED, a.tag, pending=True)

    stim.note("the rerun delivers the whole sector once")
    replay_pass(stim, a_codes, a.tag, first.data)
    wait_replays(stim)
    stim.add("XABORTCHK")
    stim.add("XSTARTS 2")
    buffer_is(stim, LOCKED, a.tag)
    check_all(stim)


def cut_in_pad(stim, rng, codes, tag, data, starts, state):
    """A replay of the held sector cut by a live gate after its last decoder beat."""
    replay_pass(stim, codes, tag, data)
    command(stim, REPLAY, tag)
    stim.add("WRPLLAST 4000", 200)
    stim.wait(4)
    live_late(stim, sector(stim, rng, 200, preamble=128), 6, emit_lead=False)
    stim.read(top.STATUS, 0, STATUS_PENDING)
    wait_replays(stim)
    stim.wait(2000)
    stim.add(f"XSTARTS {starts}")
    buffer_is(stim, state, tag)
    check_all(stim, position=False)


def test_replay_preempt_pad(stim, rng):
    setup(stim, 200)
    stim.note("a live gate after the replay's last decoder beat, during its pad")
    first = sector(stim, rng, 200, pad=cm.LANES * 240)
    [(a, a_codes)] = live(stim, first)
    stim.wait_sectors()
    check_all(stim)
    cut_in_pad(stim, rng, a_codes, a.tag, first.data, 1, LOCKED)

    # Capture is off for the late sector, so the buffer keeps the replayed
    # sector and its state shows the release.
    stim.note("with AUTO_RELEASE a pass that was complete releases the buffer at the cut")
    command(stim, RELEASE, a.tag)
    second = sector(stim, rng, 200, pad=cm.LANES * 240)
    [(b, b_codes)] = live(stim, second)
    stim.wait_sectors()
    check_all(stim)
    buffer_is(stim, HELD, b.tag)
    stim.write(top.CTRL, AUTO_RELEASE)
    cut_in_pad(stim, rng, b_codes, b.tag, second.data, 2, HELD)


def test_replay_commit_drained(stim, rng):
    setup(stim, 300)
    stim.note("a REPLAY and a COMMIT both waiting for the capture to drain")
    first = sector(stim, rng, 300)
    [(a, a_codes)] = live(stim, first)
    stim.wait(60)
    command(stim, REPLAY, a.tag)
    stim.write(top.SECTOR_BYTES, 200)
    stim.write(top.COMMIT, 1)
    stim.read(top.COMMIT, 1)
    stim.active = dataclasses.replace(stim.shadow)
    replay_pass(stim, a_codes, a.tag, first.data[:200])
    wait_replays(stim)
    stim.add("XCOMMIT")
    stim.read(top.COMMIT, 0)
    buffer_is(stim, LOCKED, a.tag)
    check_all(stim)


def test_replay_auto_retry(stim, rng):
    setup(stim, 240, ctrl=CAPTURE_EN | AUTO_RETRY)
    stim.write(ALT_SYNC_TOL, 5)
    stim.commit()
    stim.note("a sync miss auto-locks and retries with a COMMIT pending")
    missed = sector(stim, rng, 240, mark_errors=4, check_data=False)
    [(a, a_codes)] = live(stim, missed)
    if not a.frame.miss:
        raise cm.ModelError("replay_auto_retry: the live pass finds the mark")
    stim.wait(60)
    stim.write(top.SECTOR_BYTES, 180)
    stim.write(top.COMMIT, 1)
    stim.active = dataclasses.replace(stim.shadow)
    replay = replay_pass(stim, a_codes, a.tag, missed.data[:180])
    if replay.frame.position != missed.mark_end + top.EQ_DELAY:
        raise cm.ModelError("replay_auto_retry: the replay finds the mark elsewhere")
    wait_replays(stim)
    stim.add("XCOMMIT")
    stim.read(top.COMMIT, 0)
    buffer_is(stim, LOCKED, a.tag)
    check_all(stim)


def test_replay_lock_after_next(stim, rng):
    setup(stim, 120)
    stim.note("a sync miss whose auto-lock comes after the next sector started at the gap")
    stim.write(ALT_SYNC_TOL, 5)
    stim.commit()
    missed = sector(stim, rng, 120, mark_errors=4, check_data=False)
    following = sector(stim, rng, 120)
    (a, a_codes), (b, _) = live(stim, [missed, ("low", 7), following])
    if not a.frame.miss:
        raise cm.ModelError("replay_lock_after_next: the live pass finds the mark")
    stim.wait_sectors()
    check_all(stim)
    buffer_is(stim, LOCKED, a.tag)
    rejected(stim, REPLAY, b.tag, ERR_TAG)
    clear_errors(stim)

    stim.note("the locked sector is the missed one")
    replay_pass(stim, a_codes, a.tag, missed.data)
    command(stim, REPLAY, a.tag)
    wait_replays(stim)
    check_all(stim)


def test_replay_gate_at_start(stim, rng):
    setup(stim, 150)
    stim.note("measure the first drained clock after a 150-byte sector")
    live(stim, sector(stim, rng, 150))
    stim.add("WQ", 0)
    stim.add("WDRAIN 2000", 400)
    stim.wait_sectors()
    check_all(stim)

    for offset in (0, 1):
        stim.note(f"gate sampled high {offset} clocks before the replay could start")
        first = sector(stim, rng, 150)
        [(a, a_codes)] = live(stim, first)
        stim.wait(40)
        command(stim, REPLAY, a.tag)
        stim.add("WQ", 0)
        stim.add(f"WOFF {offset:x}", 400)
        [(b, _)] = live(stim, sector(stim, rng, 150), emit_lead=False)
        if b.late:
            raise cm.ModelError("replay_gate_at_start: the model starts the sector late")
        replay_pass(stim, a_codes, a.tag, first.data)
        wait_replays(stim)
        stim.add(f"XSTARTS {offset + 1:x}")
        buffer_is(stim, LOCKED, a.tag)
        command(stim, RELEASE, a.tag)
        check_all(stim)


def test_replay_reset(stim, rng):
    setup(stim, 400)
    stim.note("rst_n in mid-capture")
    live(stim, sector(stim, rng, 400))
    stim.wait(80)
    buffer_is(stim, CAPTURING)
    stim.reset(3)
    stim.read(top.ID, cm.reset_value("ID"))
    stim.read(top.BUF_STATUS, 0)
    stim.read(top.BUF_ERR, 0)
    stim.read(top.STATUS, 0x2, 0xFF1F)

    stim.note("rst_n in mid-replay")
    stim.replays = 0
    stim.cmd_errors = 0
    setup(stim, 400)
    first = sector(stim, rng, 400)
    [(a, a_codes)] = live(stim, first)
    stim.wait_sectors()
    cut = model_pass(a_codes, a.tag, stim.active)
    check_frame(cut.frame, first.data, "replay")
    expect_beats(stim, cut.frame, a.tag, True)
    command(stim, REPLAY, a.tag)
    stim.add("WRPL 4000", 200)
    stim.wait(20)
    stim.reset(3)
    stim.read(top.BUF_STATUS, 0)
    stim.read(top.STATUS, 0x2, 0xFF1F)
    stim.read(top.CNT_REPLAY, 0)
    stim.wait(2000)
    stim.add("XSTARTS 1")

    stim.note("capture and replay after the reset")
    stim.replays = 0
    stim.cmd_errors = 0
    setup(stim, 400)
    second = sector(stim, rng, 400)
    [(b, b_codes)] = live(stim, second)
    stim.wait_sectors()
    buffer_is(stim, HELD, b.tag)
    replay_pass(stim, b_codes, b.tag, second.data)
    command(stim, REPLAY, b.tag)
    wait_replays(stim)
    check_all(stim)


def test_replay_held_exact(stim, rng):
    setup(stim, 300)
    stim.write(top.SYNC_CTRL, 0x720)
    stim.write(ALT_SYNC_TOL, 7)
    stim.commit()
    stim.note("a held replay of a noisy sector repeats its live pass exactly")
    noisy = sector(stim, rng, 300, snr_db=11.0, check_data=False)
    [(a, a_codes)] = live(stim, noisy)
    stim.wait_sectors()
    check_all(stim)
    replay = replay_pass(stim, a_codes, a.tag)
    if not (np.array_equal(replay.frame.nrz, a.frame.nrz)
            and np.array_equal(replay.frame.erasure, a.frame.erasure)):
        raise cm.ModelError("replay_held_exact: the model replay differs from the live pass")
    if np.array_equal(a.frame.nrz.reshape(-1)[: a.frame.delivered_bits],
                      ch.bytes_to_bits(noisy.data)[: a.frame.delivered_bits]):
        raise cm.ModelError("replay_held_exact: the sector has no bit errors to repeat")
    command(stim, REPLAY, a.tag)
    wait_replays(stim)
    stim.add("XHELD")
    check_all(stim)
    stim.add("XLIVE 1")


def test_replay_tag_skip(stim, rng):
    setup(stim, 8)
    stim.note("lock tag 1, then 260 live sectors: the tag counter skips 1")
    [(zero, _)] = live(stim, sector(stim, rng, 8, preamble=32))
    stim.wait_sectors()
    locked = sector(stim, rng, 8, preamble=32)
    [(a, a_codes)] = live(stim, locked)
    stim.wait_sectors()
    command(stim, LOCK, a.tag)
    buffer_is(stim, LOCKED, a.tag)
    check_all(stim)

    parts = [sector(stim, rng, 8, preamble=32)]
    for _ in range(259):
        parts += [("low", 7), sector(stim, rng, 8, preamble=32)]
    original = cm.sequence
    first_tag = stim.next_tag

    def skipping(gate, first):
        result = original(gate, first)
        tag = first
        for start in np.flatnonzero(result.sos):
            if tag == a.tag:
                tag = (tag + 1) % cm.TAG_MOD
            end = start
            while not result.eos[end]:
                end += 1
            result.tag[start : end + 1] = tag
            tag = (tag + 1) % cm.TAG_MOD
        skipping.next_tag = tag
        return result

    cm.sequence = skipping
    try:
        results, _ = stim.segment(parts)
    finally:
        cm.sequence = original
    stim.next_tag = skipping.next_tag
    tags = [result.tag for result in results]
    if a.tag in tags or first_tag != (a.tag + 1) or len(set(tags)) != 255:
        raise cm.ModelError("replay_tag_skip: the run does not wrap past the locked tag")
    stim.wait_sectors()
    check_all(stim)

    stim.note("REPLAY of the locked tag replays the locked sector")
    replay_pass(stim, a_codes, a.tag, locked.data)
    command(stim, REPLAY, a.tag)
    wait_replays(stim)
    check_all(stim)


def test_regmap_timing(stim, rng):
    stim.note("reset values and writable bits of the replay timing and span registers")
    for addr, reset, bits in cm.TIMING_REGISTERS:
        stim.read(addr, reset)
        if addr == cm.ALT_TR_MODE:
            continue
        stim.write(addr, 0xFFFFFFFF)
        stim.read(addr, bits)
        stim.write(addr, 0)
        stim.read(addr, 0)
        stim.write(addr, reset)
    for mode in (cm.TR_MODE_HELD, cm.TR_MODE_RETIMED, cm.TR_MODE_AUTO):
        stim.write(cm.ALT_TR_MODE, mode)
        stim.read(cm.ALT_TR_MODE, mode)
    stim.write(cm.ALT_TR_MODE, 0x3)
    stim.read(cm.ALT_TR_MODE, cm.TR_MODE_AUTO)
    stim.write(cm.ALT_TR_MODE, cm.TR_MODE_HELD)
    stim.write(cm.ALT_TR_MODE, 0xFFFFFFFF)
    stim.read(cm.ALT_TR_MODE, cm.TR_MODE_AUTO)
    stim.note("byte strobes")
    stim.write(cm.TR_LOCK, 0x00ABCDEF, 0x4)
    stim.read(cm.TR_LOCK, (cm.reset_value("TR_LOCK") & ~0xFF0000) | 0xAB0000)
    stim.write(cm.ALT_SPAN, 0x00000A51, 0x1)
    stim.read(cm.ALT_SPAN, (cm.reset_value("ALT_SPAN") & ~0xFF) | 0x51)
    stim.write(cm.TR_LOCK, cm.reset_value("TR_LOCK"))
    stim.write(cm.ALT_SPAN, cm.reset_value("ALT_SPAN"))
    stim.note("the shadow values reach the active copy with COMMIT")
    stim.commit()
    for addr, reset, _ in cm.TIMING_REGISTERS:
        stim.read(addr, reset)
    stim.note("new status bits are clear after reset and 0x2B8 stays unmapped")
    stim.read(top.SECT_STATUS, 0)
    stim.read(top.BUF_STATUS, 0)
    stim.read_error(0x2B8)


# FAULT SECTORS
IRQ_FAULT = 1 << 4
SECT_FAULT = cm.SECT_FAULT
PREAMBLE_PEAK = 1.5  # response units, 2T preamble through {1.0, 0.4, -0.1}
ASPERITY_RISE = 8  # symbols
ASPERITY_TAU = 500.0


def fault_setup(stim, count, ctrl=CAPTURE_EN, sat=QUIET[FLT_SAT], ta=QUIET[FLT_TA],
                alt_ta=QUIET[ALT_FLT_TA], drop=QUIET[FLT_DROP], mask=cm.reset_value("FLT_MASK")):
    """Loops off, loss of lock out of reach, the other detectors as given."""
    setup(stim, count, ctrl)
    stim.faults = fm.FaultSettings(sat, ta, alt_ta, drop, mask)
    stim.fault_count = 0
    stim.alt_span = cm.reset_value("ALT_SPAN")
    stim.live_spans = []
    # The model has no asperity mode of the baseline estimate, so it is off.
    for addr, value in ((FLT_SAT, sat), (FLT_TA, ta), (ALT_FLT_TA, alt_ta), (FLT_DROP, drop),
                        (FLT_MASK, mask), (FLT_LOL, QUIET[FLT_LOL]), (FLT_TA_COMP, 0),
                        (ALT_FLT_TA_COMP, 0)):
        stim.write(addr, value)
    stim.commit()


def asperity(length, first, amplitude, end_level):
    """Injected baseline of the asperity model, in response units."""
    level = np.zeros(length)
    n = np.arange(length)
    rise = (n >= first) & (n < first + ASPERITY_RISE)
    level[rise] = amplitude * (n[rise] - first + 1) / ASPERITY_RISE
    decay = n >= first + ASPERITY_RISE
    level[decay] = amplitude * np.exp(-(n[decay] - first - ASPERITY_RISE) / ASPERITY_TAU)
    ended = decay & (level < end_level)
    if ended.any():
        level[np.argmax(ended):] = 0.0
    return level


def fault_sector(rng, data, preamble=64, scale=None, ta=None, snr_db=None):
    """A sector through the reference channel with amplitude and asperity events.

    scale is (first, last, factor) in symbols, ta is (first symbol, amplitude
    in ADC codes).
    """
    bits, mark_end = ch.sector_layout(np.asarray(data, dtype=np.uint8), preamble, 0xDDE14975, 32,
                                      24)
    total = -(-len(bits) // cm.LANES) * cm.LANES
    unit = np.array(ch.PREAMBLE_UNIT, dtype=np.uint8)
    bits = np.concatenate((bits, np.resize(unit, total - len(bits))))
    signal = ch.response_output(bits, top.RESPONSE, np.resize(unit, 8))
    if scale is not None:
        first, last, factor = scale
        signal[first:last] *= factor
    if ta is not None:
        first, amplitude = ta
        signal += asperity(len(signal), first, amplitude / ch.ADC_SCALE, 0.1 * PREAMBLE_PEAK)
    sigma = ch.noise_sigma(top.RESPONSE, snr_db) if snr_db is not None else 0.0
    codes = ch.adc_codes(signal, rng, sigma).reshape(-1, cm.LANES)
    return top.Sector(np.asarray(data, dtype=np.uint8), bits, codes, mark_end, False)


def emit_beats(stim, codes, gate):
    for beat in codes:
        stim.add(f"B {gate:x} {cm.adc_word(beat):012x}", 1)


def zero_beats(stim, count):
    stim.add(f"# {count} idle beats of code 0")
    for _ in range(count):
        stim.add("B 0 000000000000", 1)


def expect_faulty(stim, codes, tag, replay, late=False):
    """Model result of one sector with its detected faults; queues its beats and status."""
    faults = fm.sector_faults(codes, np.zeros(cm.LANES, dtype=np.int64), replay, stim.active,
                              stim.faults)
    count = len(codes)
    stream, valid, sos, eos = lone_stream(codes)
    flagged = faults.flagged.copy()
    if replay and stim.alt_span & 1:
        # Recorded spans of the live pass, from the lead ahead of each
        lead = (stim.alt_span >> 4) & 0xF
        beats = np.arange(count)
        for first, last, _ in stim.live_spans[: cm.SPANS]:
            flagged |= (beats <= last) & (beats + lead >= first)
    fault = np.zeros_like(valid)
    fault[12 : 12 + count] = flagged
    sb = cm.sb_pack(valid, sos, eos, int(replay), fault, tag * valid, int(late) * valid)
    [result], _ = cm.main_path(stream, sb, stim.active)
    expect_beats(stim, result.frame, tag, replay)
    stim.count(result)
    status, frame = stim.last_status
    status |= (cm.SECT_REPLAY if replay else 0) | (SECT_FAULT if flagged.any() else 0)
    status |= faults.kinds << 16
    if len(faults.spans) > cm.SPANS:
        status |= cm.SECT_SPAN_OVERFLOW
    if not replay:
        stim.live_spans = faults.spans
    stim.last_status = (status, frame)
    if cm.counts_as_fault(status):
        stim.fault_count += 1
        stim.irq |= IRQ_FAULT
    if replay:
        stim.irq |= IRQ_REPLAY_DONE
        stim.replays += 1
    return result, faults


def live_faulty(stim, sector):
    """Play one live sector after idle beats of code 0 and queue what the model expects."""
    tag = stim.take_tag()
    result, faults = expect_faulty(stim, sector.codes, tag, False)
    zero_beats(stim, LEAD)
    emit_beats(stim, sector.codes, 1)
    zero_beats(stim, 12)
    return result, faults


def check_faulty(stim):
    status, frame = stim.last_status
    stim.read(top.SECT_STATUS, status, top.ALL & ~top.SECT_LOCKED)
    stim.read(top.SECT_SYNC_POS, 0 if frame.miss else frame.position, 0 if frame.miss else top.ALL)
    stim.read(top.SECT_BYTES, len(frame.first))
    stim.read(top.CNT_SECTORS, stim.counts["sectors"])
    stim.read(top.CNT_SYNC_MISS, stim.counts["miss"])
    stim.read(top.CNT_FAULT, stim.fault_count)
    stim.read(top.CNT_REPLAY, stim.replays)
    stim.check_irq()


def replay_release(stim, codes, tag, spans):
    """Replay a held faulty sector flagged from its recorded spans, check its status and release it."""
    stim.live_spans = spans
    expect_faulty(stim, codes, tag, True)
    command(stim, REPLAY, tag)
    wait_replays(stim)
    check_faulty(stim)
    command(stim, RELEASE, tag)


def data_check(result, data, faults, what, expect_errors=True, unflagged_right=True):
    """Unflagged data bits must be right and, for a real case, some bits erased."""
    frame = result.frame
    if not frame.found:
        raise cm.ModelError(f"{what}: the model misses the mark")
    bits = ch.bytes_to_bits(data)[: frame.delivered_bits]
    got = frame.nrz.reshape(-1)[: frame.delivered_bits]
    erased = frame.erasure.reshape(-1)[: frame.delivered_bits].astype(bool)
    if unflagged_right and (got[~erased] != bits[~erased]).any():
        raise cm.ModelError(f"{what}: unflagged data bits are wrong")
    if expect_errors and not erased.any():
        raise cm.ModelError(f"{what}: the fault leaves no erasure")


def test_fault_saturation(stim, rng):
    fault_setup(stim, 300, sat=0x1008)
    start = 64 + 32
    stim.note("full-scale runs over 100 data beats, 8 codes in 16-beat windows")
    data = top.random_data(rng, 300)
    data[100:130] = 0xFF
    data[160:190] = 0x00
    sector_codes = fault_sector(rng, data, scale=(start + 8 * 95, start + 8 * 195, 1.6))
    result, faults = live_faulty(stim, sector_codes)
    if not faults.active[:, fm.SAT].any():
        raise cm.ModelError("fault_saturation: no saturation")
    data_check(result, data, faults, "fault_saturation")
    stim.wait_sectors()
    check_faulty(stim)

    stim.note("every full-scale code flags its beat")
    stim.faults.flt_sat = 0x0101
    stim.write(FLT_SAT, 0x0101)
    stim.commit()
    result, faults = live_faulty(stim, sector_codes)
    stim.wait_sectors()
    check_faulty(stim)

    stim.note("the next sector is clean")
    clean = top.random_data(rng, 300)
    result, faults = live_faulty(stim, fault_sector(rng, clean))
    if faults.kinds:
        raise cm.ModelError("fault_saturation: the clean sector has a fault")
    data_check(result, clean, faults, "clean sector", expect_errors=False)
    stim.wait_sectors()
    check_faulty(stim)


def test_fault_dropout(stim, rng):
    # The dropout is flagged from its first low beat (T = 1), so every wrong
    # bit must be erased.
    fault_setup(stim, 300, drop=0x00010010)
    start = 64 + 32
    for first_beat in (60, 200):
        stim.note(f"dropout to 5% over 40 data beats from beat {first_beat}")
        data = top.random_data(rng, 300)
        scale = (start + 8 * first_beat, start + 8 * (first_beat + 40), 0.05)
        result, faults = live_faulty(stim, fault_sector(rng, data, scale=scale))
        if not faults.active[:, fm.DROP].any():
            raise cm.ModelError("fault_dropout: no dropout")
        data_check(result, data, faults, "fault_dropout")
        stim.wait_sectors()
        check_faulty(stim)
    stim.note("the next sector is clean")
    clean = top.random_data(rng, 300)
    result, faults = live_faulty(stim, fault_sector(rng, clean))
    data_check(result, clean, faults, "clean sector", expect_errors=False)
    stim.wait_sectors()
    check_faulty(stim)


def test_fault_asperity(stim, rng):
    # With the loops off nothing removes the decaying baseline, so bits after
    # the fault clears can be wrong. The decoder beats are still compared with
    # the model bit for bit.
    fault_setup(stim, 400, ta=(200 << 16) | 400)
    start = 64 + 32
    for first_beat, amplitude in ((20, 64.0), (150, 48.0), (330, 64.0)):
        stim.note(f"asperity of {amplitude:.0f} codes from data beat {first_beat}")
        data = top.random_data(rng, 400)
        sector_codes = fault_sector(rng, data, ta=(start + 8 * first_beat, amplitude))
        result, faults = live_faulty(stim, sector_codes)
        if not faults.active[:, fm.TA].any():
            raise cm.ModelError("fault_asperity: no asperity fault")
        data_check(result, data, faults, "fault_asperity", unflagged_right=False)
        stim.wait_sectors()
        check_faulty(stim)
    stim.note("the next sector is clean")
    clean = top.random_data(rng, 400)
    result, faults = live_faulty(stim, fault_sector(rng, clean))
    data_check(result, clean, faults, "clean sector", expect_errors=False)
    stim.wait_sectors()
    check_faulty(stim)


def test_fault_ta_sync(stim, rng):
    fault_setup(stim, 240, ctrl=CAPTURE_EN | AUTO_RETRY, ta=(60 << 16) | 120,
                alt_ta=(8 << 16) | 120)
    stim.write(ALT_SYNC_TOL, 7)
    stim.commit()
    stim.note("an asperity of 16 codes rising 4 symbols before the sync mark")
    data = top.random_data(rng, 240)
    sector_codes = fault_sector(rng, data, preamble=64, ta=(60, 16.0))
    tag = stim.next_tag
    live_result, live_faults = live_faulty(stim, sector_codes)
    if not live_result.frame.miss or not live_faults.active[:, fm.TA].any():
        raise cm.ModelError("fault_ta_sync: the live pass must miss the mark under the asperity")

    # The replay's stream is kept at code 0 around it, because the first
    # beat's baseline measure includes the beat before it.
    zero_beats(stim, 600)
    stim.note("auto-retry with ALT_SYNC_TOL 7 and the alternate asperity thresholds")
    replay, replay_faults = expect_faulty(stim, sector_codes.codes, tag, True)
    if replay.frame.position != sector_codes.mark_end + top.EQ_DELAY:
        raise cm.ModelError("fault_ta_sync: the replay does not find the written mark")
    data_check(replay, data, replay_faults, "fault_ta_sync replay")
    wait_replays(stim)
    stim.add("WQ", 0)
    buffer_is(stim, LOCKED, tag)
    check_faulty(stim)


# RECOVERY ON THE CLOSED-LOOP HEAD MODEL
RECOVERY_SYMBOLS = 64
RECOVERY_MARGIN = 2  # symbols between a sample index and its written symbol


def asperity_end(first, amplitude, floor, rise=ASPERITY_RISE, tau=ASPERITY_TAU):
    """First sample after the asperity, as the head model ends it."""
    n = first + rise
    while abs(amplitude * np.exp(-(n - first - rise) / tau)) >= floor:
        n += 1
    return n


def expect_with_care(stim, data, mark_end, from_symbol, tag):
    """Decoder beats of a sector whose bits before from_symbol are not judged."""
    count = len(data)
    for k, byte in enumerate(data):
        care = 0
        for lane in range(cm.LANES):
            if mark_end + 1 + cm.LANES * k + lane >= from_symbol:
                care |= 1 << lane
        flags = int(k == 0) | int(k == count - 1) << 1
        stim.add(f"XE {int(byte):02x} {care:02x} {flags:x} {tag:02x}")


def test_fault_recovery(stim, rng):
    import gen_loops as gl

    setup(stim, 500)
    stim.faults = fm.FaultSettings()
    stim.fault_count = 0
    delay = gl.program_loops(top_space, stim, timing=True, blw=True, data_bytes=500)
    stim.write(FLT_TA, (100 << 16) | 200)
    stim.commit()
    stim.add("XREC")
    floor = gl.ASPERITY_END * ch.preamble_peak(gl.PW50, gl.AMPLITUDE)
    runs = 0
    for position in (100, 800, 1500):
        for seed in range(2):
            amplitude = 64.0 if seed == 0 else 48.0
            data = top.random_data(rng, 500)
            first = gl.LOCK_PREAMBLE + 32 + position
            channel = gl.Channel(phase=0.25, ppm=100.0, seed=int(rng.integers(1, 1 << 30)),
                                 events=[(gl.EVENT_ASPERITY, first, first, amplitude,
                                          ASPERITY_RISE)])
            name = f"recovery_{position}_{int(amplitude)}"
            sector_bits = gl.loop_sector(rng, name, data, channel)
            end = asperity_end(first, amplitude, floor)
            if end + RECOVERY_SYMBOLS + 256 > len(sector_bits.bits):
                raise cm.ModelError("fault_recovery: the asperity ends too late in the sector")
            stim.note(f"asperity of {amplitude:.0f} codes at data symbol {position}, "
                      f"ends near symbol {end}")
            tag = stim.take_tag()
            expect_with_care(stim, data, sector_bits.mark_end,
                             end + RECOVERY_SYMBOLS + RECOVERY_MARGIN, tag)
            stim.add(f"I {LEAD:x}", LEAD)
            gl.emit_sector(stim, sector_bits, delay)
            stim.add("I 28", 40)
            stim.add("WXE 4000", 600)
            stim.counts["sectors"] += 1
            gl.wait_loop_sectors(stim, 8000)
            runs += 1
    stim.add(f"XRECCHK {runs:x}")
    stim.read(top.CNT_SECTORS, stim.counts["sectors"])


# RETIMED REPLAY
SECT_LOL = 1 << 19


def expect_written(stim, data, tag, replay, allowed=None):
    """Decoder beats counted against the written data, erasures allowed per byte."""
    count = len(data)
    for k, byte in enumerate(data):
        flags = int(k == 0) | int(k == count - 1) << 1 | int(replay) << 2
        mask = 0xFF if allowed is None else allowed[k]
        stim.add(f"XW {int(byte):02x} {mask:02x} {flags:x} {tag:02x}")


def retimed_setup(stim, count, drop=0x00180010):
    import gen_loops as gl

    setup(stim, count, ctrl=CAPTURE_EN | AUTO_RETRY)
    delay = gl.program_loops(top_space, stim, timing=True, data_bytes=count)
    stim.write(cm.ALT_TR_MODE, cm.TR_MODE_AUTO)
    stim.write(FLT_LOL, cm.reset_value("FLT_LOL"))
    stim.write(FLT_DROP, drop)
    stim.write(FLT_AUTOLOCK, 0x1E)
    stim.write(cm.ALT_SPAN, 0xF21)
    stim.commit()
    return delay


def judged_pass_setup(stim, mode):
    """Captures on without auto-retry, for tests that judge the replay pass itself.

    Loss of lock is kept out of reach, so it erases nothing.
    """
    delay = retimed_setup(stim, RETIMED_BYTES)
    stim.write(cm.ALT_TR_MODE, mode)
    stim.write(FLT_LOL, QUIET[FLT_LOL])
    stim.commit()
    stim.write(top.CTRL, CAPTURE_EN)
    return delay


LOST_LOCK_SAT = 0x0401  # 1 full-scale code in 4-beat windows
LOST_LOCK_LEAD = 8
def corruption_setup(stim, lol=None):
    """Settings of the lost-lock cases: a saturation span starts the retry.

    About one sample in eight of the defect is at full scale and none
    outside it. One full-scale code in a 4-beat window raises saturation,
    so each defect records one span, where 3 codes left gaps and up to six
    spans. Saturation erases but does not freeze live timing, so the live loop
    integrates the defect and loses lock, while the replay freezes every
    loop over the recorded span with a lead of 8 beats. The dropout and
    asperity detectors are off, so saturation alone records spans, and loss
    of lock keeps its reset settings unless lol puts it out of reach.
    """
    if lol is None:
        lol = cm.reset_value("FLT_LOL")
    stim.lost_lock_lol = lol
    stim.write(FLT_LOL, lol)
    stim.write(FLT_SAT, LOST_LOCK_SAT)
    stim.write(FLT_DROP, QUIET[FLT_DROP])
    stim.write(FLT_TA, QUIET[FLT_TA])
    stim.write(FLT_MASK, 0x1E1F1F1E)
    stim.write(FLT_AUTOLOCK, 0x1F)
    stim.write(cm.ALT_SPAN, 0xF01 | LOST_LOCK_LEAD << 4)
    stim.commit()


def corruption(first, length):
    """A media defect that inverts and clips the signal, which drives the loop off."""
    import gen_loops as gl

    return (gl.EVENT_GAIN, first, first + length, -3.0, 0.0)


def defect_lanes(data_bytes, mark_end, first, last, margin):
    """Per data byte, the lanes whose written symbol lies within margin of a defect."""
    lanes = []
    for k in range(data_bytes):
        mask = 0
        for lane in range(cm.LANES):
            symbol = mark_end + 1 + cm.LANES * k + lane
            if first - margin <= symbol <= last + margin:
                mask |= 1 << lane
        lanes.append(mask)
    return lanes


DEFECT_MARGIN = 48  # symbols: lead, guard, detector delay and settled offset
RETIMED_BYTES = 400
CLEAN = [0] * RETIMED_BYTES  # no erasure allowed anywhere
LOST_LOCK_MARGIN = 96  # symbols: span lead 8, guard 2 and 2 beats of slack
SECT_RETIMED = cm.SECT_RETIMED


def closed_sector(stim, rng, name, channel, check_lock=False):
    import gen_loops as gl

    data = top.random_data(rng, RETIMED_BYTES)
    return data, gl.loop_sector(rng, name, data, channel, check_lock=check_lock)


def play_closed(stim, sector_bits, delay):
    """Play one modelled sector between idle beats.

    The track goes on under the head after the gate, so the idle beats that
    follow hold its continuation, which a retimed pass of a slipped capture
    reads through the capture's tail.
    """
    import gen_loops as gl

    stim.add(f"I {LEAD:x}", LEAD)
    sector_bits.channel.run_on = CLOSED_IDLE
    gl.emit_sector(stim, sector_bits, delay)
    stim.add(f"I {CLOSED_IDLE:x}", CLOSED_IDLE)


def live_closed(stim, data, tag, sector_bits, delay, allowed=CLEAN, check="0 0 0"):
    """A live closed-loop sector whose decoder bits are counted against the written data."""
    stim.add("XWCLR")
    expect_written(stim, data, tag, False, allowed)
    play_closed(stim, sector_bits, delay)
    stim.add("WXW 8000", 8000)
    stim.add(f"XWCHK {check}")


def defect_allowed(sector_bits, defects, margin=DEFECT_MARGIN):
    """Per data byte, the lanes within margin of any defect, where erasures may lie."""
    masks = [0] * RETIMED_BYTES
    for first, last in defects:
        lanes = defect_lanes(RETIMED_BYTES, sector_bits.mark_end, first, last, margin)
        masks = [x | y for x, y in zip(masks, lanes)]
    return masks


def dropout(first, length):
    import gen_loops as gl

    return (gl.EVENT_GAIN, first, first + length, 0.0, 0.0)


def lost_lock_case(stim, rng, delay, name, ppm, phase, defects, wrong_live=1):
    """A live sector with defects, its auto-retry in automatic mode, and the checks.

    The live pass must lose lock: BUF_STATUS.LOCK_LOST, with loss of lock
    in reach also the loss-of-lock kind and erasures to the end of the
    sector, and at least wrong_live wrong bits farther than
    LOST_LOCK_MARGIN from a defect. The retimed replay must deliver every
    bit it does not erase right, and the testbench bounds its erasures by
    the spans that the saturation rule gives for the played codes, widened
    by the span lead and the erasure guard (XSPANCHK).
    """
    import gen_loops as gl

    events = [corruption(first, last - first) for first, last in defects]
    channel = gl.Channel(phase=phase, ppm=ppm, seed=int(rng.integers(1, 1 << 30)),
                         events=events)
    data, sector_bits = closed_sector(stim, rng, name, channel)
    allowed = defect_allowed(sector_bits, defects, LOST_LOCK_MARGIN)
    tag = stim.take_tag()
    stim.note(f"{name}: {ppm:+.0f} ppm, {phase:+.2f} UI, defects {defects}")

    # Live pass: lock lost, wrong bits away from the defects
    live_closed(stim, data, tag, sector_bits, delay, allowed, f"ffff ffff {wrong_live:x}")
    declared = stim.lost_lock_lol != 0xFFFFFFFF
    if declared:
        stim.add(f"XTAIL {sector_bits.mark_end:x} 0 ffff 0")

    # Retimed replay
    # The auto-retry starts a few dozen clocks after the capture, so its beats
    # are queued before the status polls. A poll that waits would otherwise
    # leave the replay's beats with nothing to meet them.
    stim.add("XWCLR")
    expect_written(stim, data, tag, True)
    kinds = 0xF << 16
    stim.poll(top.SECT_STATUS, tag | 1 << 16 | (SECT_LOL if declared else 0),
              0xFF | cm.SECT_REPLAY | kinds)
    stim.poll(top.BUF_STATUS, cm.BUF_LOCK_LOST | (tag << 8), cm.BUF_LOCK_LOST | BUF_TAG_MASK)
    stim.add("WXW 12000", 12000)
    stim.add("XWCHK 0 ffff 0")
    guard = stim.active.alt_erase_guard
    stim.add(f"XSPANCHK {sector_bits.mark_end:x} {LOST_LOCK_SAT & 0xFFFF:x} {LOST_LOCK_LEAD:x} "
             f"{guard:x}")
    stim.poll(top.SECT_STATUS, tag | cm.SECT_REPLAY | SECT_RETIMED | top.SECT_SYNC_FOUND,
              0xFF | cm.SECT_REPLAY | SECT_RETIMED | top.SECT_SYNC_FOUND | cm.SECT_ABORT | SECT_LOL)
    stim.wait(200)
    return sector_bits


def test_retimed_lost_lock(stim, rng):
    """Sectors at +200 ppm from +-0.5 UI that lose lock at a mid-sector defect.

    Five seeds at each of three defect positions, the last ending 300
    symbols before the end of the data. Saturation flags the defect, but
    its live response leaves timing running, so the flag never protects the
    live loop. One retimed auto-retry in automatic mode must deliver every
    bit it does not erase right and erase only within the recorded spans
    with lead and guard.
    """
    delay = retimed_setup(stim, RETIMED_BYTES)
    corruption_setup(stim)
    stim.write(top.CTRL, CAPTURE_EN | AUTO_RETRY | 0x4)
    for index, position in enumerate((600, 1400, 2100)):
        for seed in range(5):
            first = 512 + 32 + position
            phase = 0.5 if seed % 2 == 0 else -0.5
            lost_lock_case(stim, rng, delay, f"lost_lock_{position}_s{seed}", 200.0, phase,
                           [(first, first + 800)])
    stim.add("XLIVE f")


def test_retimed_ppm(stim, rng):
    delay = retimed_setup(stim, RETIMED_BYTES)
    # Beyond the live loop's range the live pass never locks, which starts
    # the retimed retry, and loss of lock stays out of reach.
    corruption_setup(stim, lol=0xFFFFFFFF)
    stim.write(top.CTRL, CAPTURE_EN | AUTO_RETRY | 0x4)
    first = 512 + 32 + 2600
    for ppm in (1000.0, -1000.0):
        lost_lock_case(stim, rng, delay, f"ppm_{int(ppm)}", ppm, 0.25, [(first, first + 400)],
                       wrong_live=0)
    stim.add("XLIVE 2")


def test_retimed_six_defects(stim, rng):
    import gen_loops as gl

    # Each dropout lasts 12 beats, so the detector raises after 4.
    delay = retimed_setup(stim, RETIMED_BYTES, drop=0x00040010)
    stim.write(cm.ALT_TR_MODE, cm.TR_MODE_RETIMED)
    # Only the dropouts may erase here, so loss of lock stays out of reach.
    stim.write(FLT_LOL, QUIET[FLT_LOL])
    # The dropouts start 50 beats apart and last 12, inside the reset merge
    # distance, so the distance is cut to keep them six spans.
    stim.write(cm.FLT_SPAN_MERGE, 8)
    stim.commit()
    stim.write(top.CTRL, CAPTURE_EN)
    defects = [(600 + 400 * k, 600 + 400 * k + 96) for k in range(6)]
    channel = gl.Channel(phase=0.25, ppm=150.0, seed=int(rng.integers(1, 1 << 30)),
                         events=[dropout(first, last - first) for first, last in defects])
    data, sector_bits = closed_sector(stim, rng, "six_defects", channel)
    allowed = defect_allowed(sector_bits, defects)
    tag = stim.take_tag()
    stim.note("six dropouts: four spans recorded, overflow reported")
    live_closed(stim, data, tag, sector_bits, delay, allowed, "ffff 0 0")
    stim.poll(top.SECT_STATUS, cm.SECT_SPAN_OVERFLOW | (1 << 18) | tag,
              cm.SECT_SPAN_OVERFLOW | (1 << 18) | 0xFF)
    stim.poll(top.BUF_STATUS, cm.BUF_SPAN_OVERFLOW | (4 << cm.BUF_SPAN_COUNT_LSB) | LOCKED | (tag << 8),
              cm.BUF_SPAN_OVERFLOW | cm.BUF_SPAN_COUNT_MASK | BUF_STATE_MASK | BUF_TAG_MASK)
    stim.note("retimed replay: erasures only at the six defects")
    stim.add("XWCLR")
    expect_written(stim, data, tag, True, allowed)
    command(stim, REPLAY, tag)
    stim.add("WXW 12000", 12000)

    # The fifth and sixth dropouts are not recorded, so the replay's own
    # detector flags them only after their first low beats, and wrong bits
    # there are not erased. Erasures must still stay at the defects.
    stim.add("XWCHK ffff 0 0")
    stim.poll(top.SECT_STATUS, tag | cm.SECT_REPLAY | SECT_RETIMED,
              0xFF | cm.SECT_REPLAY | SECT_RETIMED)
    stim.add("XLIVE 1")


def test_retimed_auto_mode(stim, rng):
    import gen_loops as gl

    delay = retimed_setup(stim, RETIMED_BYTES)
    stim.write(FLT_TA, (100 << 16) | 200)
    stim.write(top.CTRL, CAPTURE_EN | AUTO_RETRY | 0x4)
    stim.commit()
    stim.note("an asperity sector that keeps lock: the auto-retry runs held")
    first = 512 + 32 + 600
    channel = gl.Channel(phase=0.25, ppm=100.0, seed=int(rng.integers(1, 1 << 30)),
                         events=[(gl.EVENT_ASPERITY, first, first, 48.0, ASPERITY_RISE)])
    data, sector_bits = closed_sector(stim, rng, "auto_asperity", channel)
    tag = stim.take_tag()
    expect_written(stim, data, tag, False)
    play_closed(stim, sector_bits, delay)
    stim.add("WXW 8000", 8000)
    expect_written(stim, data, tag, True)
    stim.poll(top.SECT_STATUS, tag | (1 << 17), 0xFF | (1 << 17) | SECT_LOL)
    stim.poll(top.BUF_STATUS, tag << 8, cm.BUF_LOCK_LOST | BUF_TAG_MASK)
    stim.add("WXW 12000", 12000)
    stim.poll(top.SECT_STATUS, tag | cm.SECT_REPLAY, 0xFF | cm.SECT_REPLAY | SECT_RETIMED)

    stim.note("a lost-lock sector: the auto-retry runs retimed")
    corruption_setup(stim)
    first = 512 + 32 + 1400
    lost_lock_case(stim, rng, delay, "auto_lost_lock", 200.0, 0.5, [(first, first + 800)])
    stim.add("XLIVE 2")


def test_retimed_preempt(stim, rng):
    import gen_loops as gl

    delay = judged_pass_setup(stim, cm.TR_MODE_RETIMED)
    channel = gl.Channel(phase=0.5, ppm=200.0, seed=int(rng.integers(1, 1 << 30)))
    data, sector_bits = closed_sector(stim, rng, "preempt_capture", channel)
    tag = stim.take_tag()
    stim.note("a clean sector, then a retimed replay cut by a live gate")
    expect_written(stim, data, tag, False, CLEAN)
    play_closed(stim, sector_bits, delay)
    stim.add("WXW 8000", 8000)
    stim.add("XWCHK 0 0 0")
    stim.add("XWCLR")
    expect_written(stim, data, tag, True, CLEAN)
    stim.add("XABORT 1")
    command(stim, REPLAY, tag)
    stim.add("WRPL 6000", 600)
    stim.wait(30)
    live_data, live_bits = closed_sector(
        stim, rng, "preempt_live", gl.Channel(phase=-0.25, ppm=-150.0,
                                              seed=int(rng.integers(1, 1 << 30))))
    live_tag = stim.take_tag()
    expect_written(stim, live_data, live_tag, False, CLEAN)
    stim.add(f"I {LEAD:x}", LEAD)
    gl.emit_sector(stim, live_bits, delay)
    stim.add("I 28", 40)
    stim.note("the rerun delivers the sector once")
    expect_written(stim, data, tag, True, CLEAN)
    stim.add("WXW 16000", 16000)
    stim.add("XABORTCHK")
    stim.add("XWCHK 0 0 0")
    stim.poll(top.SECT_STATUS, tag | cm.SECT_REPLAY | SECT_RETIMED,
              0xFF | cm.SECT_REPLAY | SECT_RETIMED | cm.SECT_ABORT)
    stim.read(top.CNT_REPLAY, 1)
    stim.add("XLIVE 2")


def test_retimed_reset(stim, rng):
    import gen_loops as gl

    delay = retimed_setup(stim, RETIMED_BYTES)
    stim.write(cm.ALT_TR_MODE, cm.TR_MODE_RETIMED)
    stim.commit()
    stim.write(top.CTRL, CAPTURE_EN)
    channel = gl.Channel(phase=0.5, ppm=200.0, seed=int(rng.integers(1, 1 << 30)))
    data, sector_bits = closed_sector(stim, rng, "reset_capture", channel)
    tag = stim.take_tag()
    stim.note("rst_n in a retimed pass, then an APB read in the first clock")
    expect_written(stim, data, tag, False)
    play_closed(stim, sector_bits, delay)
    stim.add("WXW 8000", 8000)
    expect_written(stim, data, tag, True)
    command(stim, REPLAY, tag)
    stim.add("WRPL 6000", 600)
    stim.wait(100)
    stim.reset(3)
    stim.read(top.ID, cm.reset_value("ID"))
    stim.read(top.BUF_STATUS, 0)
    stim.read(top.STATUS, 0x2, 0xFF1F)
    stim.read(top.CNT_REPLAY, 0)
    stim.wait(6000)
    stim.add("XSTARTS 1")
    stim.add("XLIVE 1")


def test_retimed_lock(stim, rng):
    """Retimed passes of clean captures taken at several starting phases."""
    import gen_loops as gl

    delay = judged_pass_setup(stim, cm.TR_MODE_RETIMED)
    for phase in (-0.5, -0.25, 0.0, 0.25, 0.5):
        channel = gl.Channel(phase=phase, ppm=200.0, seed=int(rng.integers(1, 1 << 30)))
        data, sector_bits = closed_sector(stim, rng, f"retimed_lock_{phase:+.2f}", channel,
                                          check_lock=True)
        tag = stim.take_tag()
        stim.note(f"capture at {phase:+.2f} UI, retimed replay")
        live_closed(stim, data, tag, sector_bits, delay)
        stim.add("XWCLR")
        expect_written(stim, data, tag, True, CLEAN)
        stim.add("XRPLLOCK 100")
        command(stim, REPLAY, tag)
        stim.add("WXW 12000", 12000)
        stim.add("XWCHK 0 0 0")
        stim.add("XRPLLOCKCHK")
        stim.poll(top.SECT_STATUS, tag | cm.SECT_REPLAY | SECT_RETIMED | top.SECT_LOCKED,
                  0xFF | cm.SECT_REPLAY | SECT_RETIMED | top.SECT_LOCKED)
        command(stim, RELEASE, tag)
    stim.add("XLIVE 5")


LOL_RAMP = 4.0  # UI over 400 symbols, far beyond the loop's frequency range
LOL_READS = (320, 440)  # beats at which the loop readbacks are taken


def lock_lost_sector(stim, rng, delay, name, channel, mask, frozen, ramp_first):
    """A live sector whose timing loop loses lock at a phase ramp.

    The loss of lock holds to the end of the sector, and its declaration
    also erases the cm.LOL_REACH beats ahead of the first flagged beat, so
    every bit from there is erased and none before it. The erased run
    cannot start before the ramp less that reach, and it must start early
    enough that the first readback is taken after the flagged beats have
    left the front end. Between the two readbacks every frozen
    loop must hold, and timing, which the mask leaves running, must move.
    Without the freeze some LMS coefficients move there. The gain and
    baseline readbacks of this channel hold even without it, so their
    freeze is checked but not shown to be needed.
    """
    import gen_loops as gl

    data, sector_bits = closed_sector(stim, rng, name, channel)
    tag = stim.take_tag()
    reach = max(stim.active.erase_guard, cm.LOL_REACH)
    earliest = ramp_first - cm.LANES * (reach + 1) - delay
    latest = cm.LANES * (LOL_READS[0] - 4 - reach - 1) - delay
    readbacks = [top.RB_GAIN, top.RB_BASELINE] + [top.RB_COEF0 + 4 * k for k in range(10)]
    stim.write(FLT_MASK, mask)
    stim.commit()
    stim.note(f"{name}: FLT_MASK 0x{mask:08x}, phase ramp of {LOL_RAMP} UI from symbol "
              f"{ramp_first}")
    stim.add("XWCLR")
    expect_written(stim, data, tag, False, CLEAN)
    stim.add(f"I {LEAD:x}", LEAD)
    gl.emit_sector(stim, sector_bits, delay)
    stim.add("I 28", 40)
    stim.add(f"WB {LOL_READS[0]:x} 4000", 0)
    for addr in readbacks + [top.RB_FREQ]:
        stim.add(f"RS {addr:03x}", 4)
    stim.add(f"WB {LOL_READS[1]:x} 4000", 0)
    if frozen:
        for addr in readbacks:
            stim.add(f"RSAME {addr:03x}", 4)
    else:
        stim.add(f"XRDIFFANY {top.RB_COEF0:03x} a", 40)
    stim.add(f"RDIFF {top.RB_FREQ:03x}", 4)
    stim.add("WXW 8000", 8000)
    stim.add("XWCHK ffff ffff 0")
    stim.add(f"XTAIL {sector_bits.mark_end:x} {earliest:x} {latest:x} 1")
    stim.poll(top.SECT_STATUS, tag | SECT_LOL | SECT_FAULT | top.SECT_SYNC_FOUND,
              0xFF | (0xF << 16) | SECT_FAULT | top.SECT_SYNC_FOUND | cm.SECT_REPLAY)


def test_fault_lock_lost(stim, rng):
    """Erasures and freeze from a loss of lock declared in mid-sector."""
    import gen_loops as gl

    setup(stim, RETIMED_BYTES, ctrl=0)
    delay = gl.program_loops(top_space, stim, timing=True, lms=True, agc=True, blw=True,
                             data_bytes=RETIMED_BYTES)
    stim.write(FLT_LOL, cm.reset_value("FLT_LOL"))
    stim.commit()
    ramp_first = gl.LOCK_PREAMBLE + 32 + 1000
    seed = int(rng.integers(1, 1 << 30))
    ramp = [(gl.EVENT_PHASE, ramp_first, ramp_first + 400, LOL_RAMP, 0.0)]

    # The same channel twice: loss of lock erasing only, then with its
    # reset mask, which also freezes the LMS, gain and baseline loops.
    for mask, frozen in ((0x101F1F1F, False), (0x1E1F1F1F, True)):
        channel = gl.Channel(phase=0.25, ppm=100.0, seed=seed, events=ramp)
        lock_lost_sector(stim, rng, delay, f"lock_lost_{mask >> 24:02x}", channel, mask, frozen,
                         ramp_first)

    stim.note("the next sector starts clean")
    channel = gl.Channel(phase=-0.25, ppm=-100.0, seed=int(rng.integers(1, 1 << 30)))
    data, sector_bits = closed_sector(stim, rng, "after_lock_lost", channel)
    tag = stim.take_tag()
    live_closed(stim, data, tag, sector_bits, delay)
    stim.poll(top.SECT_STATUS, tag | top.SECT_SYNC_FOUND, 0xFF | (0xF << 16) | SECT_FAULT
              | top.SECT_SYNC_FOUND)


HELD_LOCK_COUNT = 8
HELD_LOCK = HELD_LOCK_COUNT << 16 | 0xFFFF
ACQUISITION_LIMIT = 38  # beat


def test_held_acquisition_limit(stim, rng):
    """Lock and loss of lock of held replays, timed by the held schedule.

    The lock threshold is 65,535, the largest value the lock detector's
    average can take, so the lock comes with the eighth used error whatever
    the samples and never drops. A held pass runs the live schedule with
    a move of 0: S is c0 + 9, acquisition errors are used from beat 16, and
    the eighth (beat 23) is formed in clock c0 + 27. A live sector slews for
    up to four clocks, so its eighth error is formed by clock c0 + 30. The
    acquisition limit of beat 38 leaves every such sector locked in time, so
    neither pass may lose lock. A pass on the retimed schedule measures
    beats b + 1 and b + 2 after the recorded slew beat b (16 or later), so
    it would start acquiring at beat 31 at the earliest, form its eighth
    error in clock c0 + 42 and miss the limit.
    """
    import gen_loops as gl

    delay = retimed_setup(stim, RETIMED_BYTES)
    stim.write(cm.ALT_TR_MODE, cm.TR_MODE_HELD)
    stim.write(cm.TR_LOCK, HELD_LOCK)
    stim.write(FLT_LOL, ACQUISITION_LIMIT << 16 | 0xFFFF)
    # Alternate gains far from the live ones, which a held pass must not use
    stim.write(cm.ALT_TR_GAIN_ACQ, 0x0101)
    stim.write(cm.ALT_TR_GAIN_TRK, 0x0101)
    stim.commit()
    stim.write(top.CTRL, CAPTURE_EN)
    passes = 0
    for phase in (-0.5, 0.25, 0.5):
        channel = gl.Channel(phase=phase, ppm=200.0, seed=int(rng.integers(1, 1 << 30)))
        data, sector_bits = closed_sector(stim, rng, f"held_limit_{phase:+.2f}", channel)
        tag = stim.take_tag()
        stim.note(f"capture at {phase:+.2f} UI, held replay under an acquisition limit"
                  f" of beat {ACQUISITION_LIMIT}")
        live_closed(stim, data, tag, sector_bits, delay)
        status_mask = 0xFF | cm.SECT_REPLAY | top.SECT_LOCKED | SECT_LOL | SECT_FAULT
        stim.poll(top.SECT_STATUS, tag | top.SECT_LOCKED, status_mask)
        stim.read(top.BUF_STATUS, tag << 8, cm.BUF_LOCK_LOST | BUF_TAG_MASK)
        stim.add("XWCLR")
        expect_written(stim, data, tag, True, CLEAN)
        command(stim, REPLAY, tag)
        stim.add("WXW 12000", 12000)
        stim.add("XWCHK 0 0 0")
        stim.add("XHELD")
        stim.poll(top.SECT_STATUS, tag | cm.SECT_REPLAY | top.SECT_LOCKED,
                  status_mask | SECT_RETIMED)
        passes += 1
        stim.read(top.CNT_REPLAY, passes)
        command(stim, RELEASE, tag)
    stim.add("XLIVE 3")


def test_fault_dropout_loops(stim, rng):
    import gen_loops as gl

    # Ordinary beats of this channel reach an envelope of about 28, so a
    # threshold of 6 for 2 beats flags only the dropout.
    delay = retimed_setup(stim, RETIMED_BYTES, drop=0x00020006)
    stim.write(FLT_LOL, QUIET[FLT_LOL])
    stim.write(top.CTRL, CAPTURE_EN)
    stim.commit()
    for position in (600, 1800):
        first = 512 + 32 + position
        defects = [(first, first + 400)]
        channel = gl.Channel(phase=0.5, ppm=200.0, seed=int(rng.integers(1, 1 << 30)),
                             events=[dropout(first, 400)])
        data, sector_bits = closed_sector(stim, rng, f"dropout_{position}", channel)
        tag = stim.take_tag()
        stim.note(f"closed loops, a 400-symbol dropout at data symbol {position}")
        live_closed(stim, data, tag, sector_bits, delay, defect_allowed(sector_bits, defects))
        stim.poll(top.SECT_STATUS, tag | (1 << 18) | SECT_FAULT, 0xFF | (0xF << 16) | SECT_FAULT)

        stim.note("the next sector is clean")
        channel = gl.Channel(phase=-0.25, ppm=-200.0, seed=int(rng.integers(1, 1 << 30)))
        data, sector_bits = closed_sector(stim, rng, f"after_dropout_{position}", channel)
        tag = stim.take_tag()
        live_closed(stim, data, tag, sector_bits, delay)
        stim.poll(top.SECT_STATUS, tag, 0xFF | (0xF << 16) | SECT_FAULT)


RETRY_TESTS = {
    "replay_stale_tag": test_replay_stale_tag,
    "replay_lock_capture": test_replay_lock_capture,
    "replay_pass": test_replay_pass,
    "replay_busy_release": test_replay_busy_release,
    "replay_overflow": test_replay_overflow,
    "replay_gap": test_replay_gap,
    "replay_preempt": test_replay_preempt,
    "replay_preempt_pad": test_replay_preempt_pad,
    "replay_commit_drained": test_replay_commit_drained,
    "replay_auto_retry": test_replay_auto_retry,
    "replay_lock_after_next": test_replay_lock_after_next,
    "replay_gate_at_start": test_replay_gate_at_start,
    "replay_reset": test_replay_reset,
    "replay_held_exact": test_replay_held_exact,
    "replay_tag_skip": test_replay_tag_skip,
    "regmap_timing": test_regmap_timing,
    "fault_saturation": test_fault_saturation,
    "fault_dropout": test_fault_dropout,
    "fault_asperity": test_fault_asperity,
    "fault_ta_sync": test_fault_ta_sync,
    "fault_recovery": test_fault_recovery,
    "fault_dropout_loops": test_fault_dropout_loops,
    "retimed_lost_lock": test_retimed_lost_lock,
    "retimed_lock": test_retimed_lock,
    "retimed_ppm": test_retimed_ppm,
    "retimed_six_defects": test_retimed_six_defects,
    "retimed_auto_mode": test_retimed_auto_mode,
    "retimed_preempt": test_retimed_preempt,
    "retimed_reset": test_retimed_reset,
    "held_acquisition_limit": test_held_acquisition_limit,
    "fault_lock_lost": test_fault_lock_lost,
}


def register(space):
    """Add the retry tests and the new registers to gen_top's tables."""
    top_space.update(space)
    for name, value in space.items():
        setattr(top, name, value)
    space["TESTS"].update(RETRY_TESTS)
    mapped = [addr for addr, _, _ in cm.TIMING_REGISTERS]
    space["UNMAPPED"][:] = [addr for addr in space["UNMAPPED"] if addr not in mapped]
