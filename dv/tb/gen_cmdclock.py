import crb_model as cm
from crb_model import ALT_SYNC_TOL, FLT_AUTOLOCK
import gen_races as rc
import gen_retry as gr

# CLOCKS
# Clock k is the clock that ends at the k-th rising edge after WQ returns.
# Beat j queued after WQ is sampled at edge j + 1 and enters the front end
# in the clock that edge + 1 starts, clock j + 3, so sector beat b of a
# segment enters it in clock LEAD + 3 + b. A write called in clock t has its
# access phase in clock t + 2 and returns there. A read called in clock t
# returns the register as it is in clock t + 2 and returns in clock t + 3.
SECTOR_BYTES = 64
STATUS_LATENCY = 78  # last beat into the front end to its status read back
HELD_LAST_OUT = 7  # frc_pass_start to the held pass's last beat on itp_data
RETRY_SYNC_TOL = 5  # the replay finds a mark with 4 errors


class Clock:
    """The clock of the command thread since the last WQ."""

    def __init__(self, stim):
        self.stim = stim
        self.now = 0

    def queue(self):
        self.stim.add("WQ", 0)
        self.now = 0

    def until(self, clock):
        if clock < self.now:
            raise cm.ModelError(f"command_clock: clock {clock} is already past ({self.now})")
        if clock > self.now:
            self.stim.wait(clock - self.now)
        self.now = clock

    def read_in(self, clock, addr, value, mask):
        self.until(clock - 2)
        self.stim.read(addr, value, mask)
        self.now = clock + 1

    def command(self, op, tag):
        """A BUF_CMD write now; returns the clock of its access phase."""
        gr.command(self.stim, op, tag)
        self.now += 2
        return self.now

    def command_reaching(self, clock, op, tag):
        """A BUF_CMD write that reaches the buffer in clock, after its access phase."""
        self.until(clock - 3)
        gr.command(self.stim, op, tag)
        self.now = clock - 1


def status_word(state, tag, pending=False):
    value = state | tag << 8 | (cm.BUF_PENDING if pending else 0)
    return value, gr.BUF_STATE_MASK | gr.BUF_TAG_MASK | cm.BUF_PENDING


def live_sector(stim, clock, rng, **kwargs):
    """A lone live sector after WQ; returns its result, codes, data and the
    clocks its first and last beats enter the front end."""
    clock.queue()
    written = gr.sector(stim, rng, SECTOR_BYTES, **kwargs)
    [(result, codes)] = gr.live(stim, written)
    first = gr.LEAD + 3
    last = first + len(written.codes) - 1
    return result, codes, written.data, first, last


def settle(stim, state, tag):
    stim.wait_sectors()
    gr.check_all(stim)
    gr.buffer_is(stim, state, tag)
    stim.read(gr.top.BUF_ERR, 0)


# CASES
def status_clock(stim, clock, rng):
    top = gr.top
    for offset in (STATUS_LATENCY - 1, STATUS_LATENCY):
        posted = offset >= STATUS_LATENCY
        stim.note(f"status: CNT_SECTORS and DRAINED read {offset} clocks after the last beat")
        result, _, _, _, last = live_sector(stim, clock, rng)
        count = stim.counts["sectors"]
        clock.read_in(last + offset, top.CNT_SECTORS, count if posted else count - 1, gr.top.ALL)
        settle(stim, gr.HELD, result.tag)

        result, _, _, _, last = live_sector(stim, clock, rng)
        clock.read_in(last + offset, top.STATUS, 0x2 if posted else 0, 0x2)
        settle(stim, gr.HELD, result.tag)


def capture_clock(stim, clock, rng, held):
    for offset in (0, 1):
        stim.note(f"BUF_STATUS {offset} clocks after the first beat enters the front end")
        result, _, _, first, _ = live_sector(stim, clock, rng)
        if offset == 0:
            value, mask = status_word(gr.HELD, held)
        else:
            value, mask = status_word(gr.CAPTURING, result.tag)
        clock.read_in(first + offset, gr.top.BUF_STATUS, value, mask)
        settle(stim, gr.HELD, result.tag)
        held = result.tag


def capture_start_clock(stim, clock, rng):
    """A LOCK of the starting sector's own tag in the clock its capture
    starts is rejected, and one clock later it is accepted. A CTRL write
    whose access phase is in that clock acts from the next one, so setting
    CAPTURE_EN there misses the sector and one clock earlier captures it."""
    top = gr.top
    for offset, accepted in ((0, False), (1, True)):
        stim.note(f"LOCK of the new tag reaching the buffer {offset:+d} clocks from the "
                  f"capture start")
        result, _, _, first, _ = live_sector(stim, clock, rng)
        clock.command_reaching(first + offset, gr.LOCK, result.tag)
        if accepted:
            stim.read(top.BUF_ERR, 0)
            settle(stim, gr.LOCKED, result.tag)
            gr.command(stim, gr.RELEASE, result.tag)
        else:
            stim.cmd_errors += 1
            stim.irq |= gr.IRQ_CMD_ERROR
            stim.read(top.BUF_ERR, gr.ERR_TAG)
            gr.clear_errors(stim)
            settle(stim, gr.HELD, result.tag)
    held = result.tag

    stim.write(top.CTRL, 0)
    for offset, captured in ((-1, True), (0, False)):
        stim.note(f"CTRL.CAPTURE_EN set with its access phase {offset:+d} clocks from the "
                  f"capture start")
        result, _, _, first, _ = live_sector(stim, clock, rng)
        clock.until(first + offset - 2)
        stim.write(top.CTRL, gr.CAPTURE_EN)
        clock.now = first + offset
        held = result.tag if captured else held
        settle(stim, gr.HELD, held)
        stim.write(top.CTRL, 0)
    stim.write(top.CTRL, gr.CAPTURE_EN)


def replay_pending_clock(stim, clock, tag, codes, data):
    """BUF_STATUS and STATUS after a REPLAY of a drained, held sector. The
    REPLAY written in clock a reaches the buffer in a + 1, reads back
    pending in a + 2 and starts there, so a + 3 reads Replaying."""
    top = gr.top
    both = gr.STATUS_PENDING | gr.STATUS_REPLAYING
    reads = (
        (2, top.BUF_STATUS, *status_word(gr.LOCKED, tag, pending=True)),
        (2, top.STATUS, gr.STATUS_PENDING, both),
        (3, top.BUF_STATUS, *status_word(gr.REPLAYING, tag)),
        (3, top.STATUS, gr.STATUS_REPLAYING, both),
    )
    for offset, addr, value, mask in reads:
        stim.note(f"REPLAY with its access phase in clock a: 0x{addr:03x} in a + {offset}")
        gr.replay_pass(stim, codes, tag, data)
        clock.queue()
        clock.until(4)
        access = clock.command(gr.REPLAY, tag)
        clock.read_in(access + offset, addr, value, mask)
        gr.wait_replays(stim)
        gr.check_all(stim)
        gr.buffer_is(stim, gr.LOCKED, tag)
        stim.read(top.BUF_ERR, 0)
        gr.command(stim, gr.RELEASE, tag)


def cancel_clock(stim, clock, rng):
    """A REPLAY during the capture starts in the first drained clock, 78
    clocks after the last beat. A CANCEL that reaches the buffer there
    withdraws it, one that reaches it a clock later finds the pass running."""
    for offset, withdrawn in ((0, True), (1, False)):
        stim.note(f"CANCEL reaching the buffer {offset} clocks after the pending start clock")
        result, codes, data, _, last = live_sector(stim, clock, rng)
        start = last + STATUS_LATENCY
        clock.until(gr.LEAD + 20)
        clock.command(gr.REPLAY, result.tag)
        if not withdrawn:
            gr.replay_pass(stim, codes, result.tag, data)
        clock.command_reaching(start + offset, gr.CANCEL, result.tag)
        stim.read(gr.top.BUF_ERR, 0)
        rc.wait_withdrawn(stim, withdrawn)
        gr.check_all(stim)
        rc.locked_idle(stim, result.tag)
        gr.command(stim, gr.RELEASE, result.tag)


def release_autolock_clock(stim, clock, rng):
    """A sector that misses its mark auto-locks in the clock its status is
    posted, 77 clocks after its last beat. A RELEASE in that clock loses to
    the lock, one in the clock after it unlocks the sector."""
    top = gr.top
    for offset in (STATUS_LATENCY - 1, STATUS_LATENCY):
        stim.note(f"sync miss: CNT_SECTORS read {offset} clocks after the last beat")
        result, _, _, _, last = live_sector(stim, clock, rng, mark_errors=4, check_data=False)
        if not result.frame.miss:
            raise cm.ModelError("command_clock: the sector finds its mark")
        count = stim.counts["sectors"]
        posted = offset >= STATUS_LATENCY
        clock.read_in(last + offset, top.CNT_SECTORS, count if posted else count - 1, top.ALL)
        settle(stim, gr.LOCKED, result.tag)
        gr.command(stim, gr.RELEASE, result.tag)

    for offset, state in ((-1, gr.LOCKED), (0, gr.LOCKED), (1, gr.HELD)):
        stim.note(f"sync miss: RELEASE reaching the buffer {offset:+d} clocks from the auto-lock")
        result, _, _, _, last = live_sector(stim, clock, rng, mark_errors=4, check_data=False)
        clock.command_reaching(last + STATUS_LATENCY - 1 + offset, gr.RELEASE, result.tag)
        settle(stim, state, result.tag)
        gr.command(stim, gr.RELEASE, result.tag)


def lock_autorelease_clock(stim, clock, rng):
    """With AUTO_RELEASE a held pass is released in the clock before its
    last beat enters the front end. A LOCK in that clock wins, one a clock
    earlier finds the sector locked already and is undone by the release."""
    top = gr.top
    stim.write(gr.top.CTRL, gr.CAPTURE_EN | gr.AUTO_RELEASE)
    result, codes, data, first, last = live_sector(stim, clock, rng)
    settle(stim, gr.HELD, result.tag)
    beats = last - first + 1
    for offset, state in ((-1, gr.HELD), (0, gr.LOCKED)):
        stim.note(f"AUTO_RELEASE: LOCK reaching the buffer {offset:+d} clocks from the release")
        gr.replay_pass(stim, codes, result.tag, data)
        clock.queue()
        clock.until(4)
        access = clock.command(gr.REPLAY, result.tag)
        pass_start = access + 3  # frc_pass_start, a clock after the pass starts
        release = pass_start + beats + HELD_LAST_OUT
        clock.command_reaching(release + offset, gr.LOCK, result.tag)
        gr.wait_replays(stim)
        gr.check_all(stim)
        gr.buffer_is(stim, state, result.tag)
        stim.read(top.BUF_ERR, 0)
        if state == gr.LOCKED:
            gr.command(stim, gr.RELEASE, result.tag)
    stim.write(gr.top.CTRL, gr.CAPTURE_EN)


def autoretry_clock(stim, clock, rng):
    """With AUTO_RETRY a sync miss makes its replay pending in the clock its
    status is posted, and the pass starts in the next clock, the first in
    which the replay reads back pending and the data path is drained. A
    REPLAY of its tag in the posting clock is served by that replay and a
    RELEASE there changes nothing. From the next clock both are rejected
    as busy. A CANCEL withdraws the replay in either clock and is too late
    one clock after the start."""
    top = gr.top
    stim.write(ALT_SYNC_TOL, RETRY_SYNC_TOL)
    stim.commit()
    stim.write(top.CTRL, gr.CAPTURE_EN | gr.AUTO_RETRY)
    cases = (
        (gr.REPLAY, 0, True, 0),
        (gr.REPLAY, 1, True, gr.ERR_BUSY),
        (gr.RELEASE, 0, True, 0),
        (gr.RELEASE, 1, True, gr.ERR_BUSY),
        (gr.CANCEL, 0, False, 0),
        (gr.CANCEL, 1, False, 0),
        (gr.CANCEL, 2, True, 0),
    )
    names = {gr.REPLAY: "REPLAY", gr.RELEASE: "RELEASE", gr.CANCEL: "CANCEL"}
    for op, offset, runs, error in cases:
        stim.note(f"auto-retry: {names[op]} reaching the buffer {offset:+d} clocks from the "
                  f"clock the replay is made pending")
        result, codes, data, _, last = live_sector(stim, clock, rng, mark_errors=4,
                                                   check_data=False)
        if not result.frame.miss:
            raise cm.ModelError("command_clock: the sector finds its mark")
        if runs:
            replay = gr.replay_pass(stim, codes, result.tag, data)
            if not replay.frame.found:
                raise cm.ModelError("command_clock: the replay misses the mark")
        clock.command_reaching(last + STATUS_LATENCY - 1 + offset, op, result.tag)
        if error:
            stim.cmd_errors += 1
            stim.irq |= gr.IRQ_CMD_ERROR
        stim.read(top.BUF_ERR, error)
        rc.wait_withdrawn(stim, not runs)
        gr.check_all(stim)
        rc.locked_idle(stim, result.tag)
        gr.clear_errors(stim)
        gr.command(stim, gr.RELEASE, result.tag)
    stim.write(top.CTRL, gr.CAPTURE_EN)


# TEST
def test_command_clock(stim, rng):
    """The clock in which BUF_CMD acts, at the ports and registers.

    A command acts in the clock after the access phase of its write. Every
    case places one access or one read in an exact clock, counted from the
    beats the test queues, and the clock next to it, so that a rule one
    clock early or late fails one of the pair. Status posting, DRAINED and
    the Capturing state are read clock by clock first, because the command
    races are timed from them."""
    gr.setup(stim, SECTOR_BYTES)
    stim.write(FLT_AUTOLOCK, cm.reset_value("FLT_AUTOLOCK"))
    stim.commit()
    clock = Clock(stim)

    status_clock(stim, clock, rng)
    capture_clock(stim, clock, rng, stim.next_tag - 1)
    capture_start_clock(stim, clock, rng)

    stim.note("a sector to replay")
    result, codes, data, _, _ = live_sector(stim, clock, rng)
    settle(stim, gr.HELD, result.tag)
    replay_pending_clock(stim, clock, result.tag, codes, data)

    cancel_clock(stim, clock, rng)
    release_autolock_clock(stim, clock, rng)
    lock_autorelease_clock(stim, clock, rng)
    autoretry_clock(stim, clock, rng)


TESTS = {
    "command_clock": test_command_clock,
}


def register(space):
    """Add the command clock test to gen_top's table."""
    space["TESTS"].update(TESTS)
