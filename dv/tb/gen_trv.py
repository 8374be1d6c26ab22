import math

import numpy as np

import crb_model as cm
import gen_fest as gf
import gen_loops as gl
import gen_retry as gr
import gen_slip as gs

ZPS_BYTES = 256
FAR_WORD = 0x56  # 86 steps, 0.33 UI from word 0 the short way
CORDIC_ERROR = 5  # 2^-10 UI, the specified bound for vectors of magnitude 32 or more
ZPS_BEATS = (2, 3)  # beats of a live sector measured for zero-phase start


# ZERO-PHASE START
def preamble_phase(samples):
    """Exact preamble phase of 16 front-end samples, in 2^-10 UI."""
    n = np.arange(len(samples))
    i_sum = float(np.sum(samples * np.cos(math.pi * n / 2)))
    q_sum = -float(np.sum(samples * np.sin(math.pi * n / 2)))
    turn = math.atan2(q_sum, i_sum) / (2 * math.pi)
    return (4.0 * turn % 1.0) * 1024.0


def zps_steps(theta):
    """Steps the CORDIC can round the phase theta to, lowest first.

    The angle is within CORDIC_ERROR of theta and is rounded half up to a
    step of 8 units, so the step is one of at most two neighbours.
    """
    low = math.floor((theta - CORDIC_ERROR) / 8.0 + 0.5)
    high = math.floor((theta + CORDIC_ERROR) / 8.0 + 0.5)
    return low, high


def front_end_codes(sector, word):
    """ADC codes of the first beats of a sector sampled at a held word."""
    head = gl.replica(sector)
    steps = cm.signed(word, 7)
    codes, near = head.codes(max(ZPS_BEATS) + 1, steps=steps)
    return codes, near


def landing_window(sector, word, target):
    """Words in which a zero-phase start from word must leave the accumulator.

    Beats 2 and 3 are sampled at the word the sector before left, and the
    move takes the preamble to the target phase from there.
    """
    codes, near = front_end_codes(sector, word)
    if near[list(ZPS_BEATS)].any():
        raise cm.ModelError(f"{sector.name}: a measured code lies on a rounding boundary")
    samples = 4.0 * codes[list(ZPS_BEATS)].reshape(-1)
    low, high = zps_steps(preamble_phase(samples))
    return (word + target - high) % gl.PHASE_STEPS, (word + target - low) % gl.PHASE_STEPS


def expect_word(stim, low, high):
    """RB_PHASE holds a whole step in [low, high], read the short way round."""
    span = (high - low) % gl.PHASE_STEPS
    if cm.signed(low, 7) + span <= 63:
        first, last, check = cm.signed(low, 7), cm.signed(low, 7) + span, "RRANGES"
    else:
        first, last, check = low, low + span, "RRANGE"
    stim.add(f"{check} {cm.RB_PHASE:03x} {(first << 16) & 0x7FFFFF:x} {((last << 16) | 0xFFFF) & 0x7FFFFF:x} "
             f"7fffff")


def zps_sector(stim, rng, delay, name, ctrl, phase_word, channel_phase):
    """One live sector with the loop off, checked against the written data."""
    stim.write(cm.TR_CTRL, ctrl)
    stim.write(cm.TR_PHASE, phase_word)
    stim.commit()
    channel = gl.Channel(phase=channel_phase, reference=0, seed=int(rng.integers(1, 1 << 30)))
    sector = gl.loop_sector(rng, name, gr.top.random_data(rng, ZPS_BYTES), channel, check_lock=True)
    gl.play(stim, [sector], delay)
    gl.wait_loop_sectors(stim)
    gl.check_loop_status(stim, locked=False)
    return sector


def held_word(stim, rng, delay, name, word):
    """A sector with zero-phase start off leaves the word at TR_PHASE."""
    stim.note(f"{name}: LOOP_EN 0, ZPS_EN 0, TR_PHASE 0x{word:02x}")
    zps_sector(stim, rng, delay, name, 0, word, -cm.signed(word, 7) / gl.PHASE_STEPS)
    stim.read(cm.RB_PHASE, word << 16)


def zps_landing(stim, rng, delay, name, previous, phase_word):
    """A sector with zero-phase start on after one that left the word at previous."""
    stim.note(f"{name}: LOOP_EN 0, ZPS_EN 1, TR_PHASE 0x{phase_word:02x}, word 0x{previous:02x} "
              f"before")
    target = gl.zps_target()
    sector = zps_sector(stim, rng, delay, name, gl.TR_ZPS_EN, phase_word, 0.0)
    low, high = landing_window(sector, previous, target)
    stim.note(f"{name}: preamble at target {target} from word 0x{previous:02x} gives words "
              f"{low} to {high}")
    expect_word(stim, low, high)


# TESTS
def test_live_zps_loop_off(stim, rng):
    """Zero-phase start with the timing loop off, after sectors that left the word far off."""
    g = gr.top_space
    delay = gl.program_loops(g, stim, timing=False, data_bytes=ZPS_BYTES)

    # Word far off, then the move from there
    held_word(stim, rng, delay, "far_word", FAR_WORD)
    zps_landing(stim, rng, delay, "zps_from_far", FAR_WORD, 0)

    # TR_PHASE far off, word at 0 before
    held_word(stim, rng, delay, "near_word", 0)
    zps_landing(stim, rng, delay, "zps_far_phase", 0, FAR_WORD)

    # A held word after a move
    held_word(stim, rng, delay, "after_move", FAR_WORD)
    stim.check_irq()


TESTS = {
    "live_zps_loop_off": test_live_zps_loop_off,
}


def register(space):
    """Add the retimed estimate and live zero-phase-start tests to gen_top's table."""
    space["TESTS"].update(TESTS)
