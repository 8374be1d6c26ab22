import numpy as np

import channel as ch
import crb_model as cm
import gen_aspspread as asp
import gen_loops as gl
import gen_recover as rv
import gen_retry as gr
import gen_slipdecl as gs
import gen_sliptail as st

SECTOR_DATA_BYTES = rv.SECTOR_DATA_BYTES
DRAW_SEED = 60417
LOCK_CLASS, STEP_CLASS, STEP_OFF_CLASS = 1, 2, 3

# LOCK AFTER AN ASPERITY
# Data symbols of the asperity. Past about 2,700 the recovery point comes
# too close to the end of the sector to judge.
LOCK_FIRST = (150, 2700)
LOCK_PPM = 200.0  # either way
LOCK_SPREAD = 40  # ordinary draws, one per slice of LOCK_FIRST

# Draws at data symbols 380 to 920, where false declarations are most
# frequent. Whether a draw declares depends on the sectors played before it,
# so the run is kept whole and in order. 2332, 2346, 2369 and 2371 post loss
# of lock where the RTL has the fault.
LOCK_SEEDS = (2323, 2327, 2332, 2335, 2340, 2342, 2346, 2354, 2357, 2358, 2359, 2365, 2369, 2370,
              2371)

# STEPS IN AN ASPERITY TAIL
STEP_AFTER = (450, 850)  # symbols after the asperity starts
STEP_OFF_AFTER = (600, 720)  # with the baseline loop off
STEP_SPREAD = 4  # ordinary draws of each step size and sign
STEP_OFF_SPREAD = 2
CONTROLS = 2

# Draws played ahead of the ordinary ones, kept whole and in order as
# LOCK_SEEDS. 122 and 660 deliver wrong bits unerased where the RTL has the
# fault.
STEP_SEEDS = tuple(range(100, 123)) + tuple(range(650, 661))


def sector_setup(stim, blw):
    """Registers at the channel's settings before each sector, so that every draw stands alone."""
    done = getattr(stim, "sectors_done", 0)
    delay = rv.reset_setup(stim, blw=blw, adapt_start=0)
    stim.sectors_done = done
    return delay


# LOCK SECTORS
def lock_position(rng, part=0, parts=1):
    width = (LOCK_FIRST[1] - LOCK_FIRST[0]) / parts
    return int(round(LOCK_FIRST[0] + width * (part + float(rng.uniform()))))


def lock_sector(stim, seed, part=0, parts=1):
    """One live asperity sector judged as the recovery target states, with no loss of lock."""
    rng = np.random.default_rng([DRAW_SEED, LOCK_CLASS, seed])
    position = lock_position(rng, part, parts)
    ppm = float(rng.uniform(-LOCK_PPM, LOCK_PPM))
    delay = sector_setup(stim, blw=True)
    name = f"lock{seed:05d}"
    data, sector, start, first, end, judged = asp.asperity_sector(rng, name, position, ppm, 0.0)
    stim.note(f"{name}: start {start:+.3f} UI, {ppm:+.1f} ppm, asperity at data symbol "
              f"{position} (symbol {first}), ends at symbol {end}, bits judged from symbol "
              f"{judged}")
    tag = stim.take_tag()
    stim.add("XWCLR")
    asp.expect_recovered(stim, data, tag, first, judged, False)
    rv.play_sector(stim, sector, delay, asp.TAU)
    stim.add("WXE 8000", 4000)
    stim.add("WXW 8000", 4000)
    stim.add("XWCHK 0 0 0")
    asp.live_done(stim, tag)
    return dict(name=name, position=position, ppm=ppm, start=start, first=first, end=end)


# STEP SECTORS
def step_sector(stim, seed, step, blw):
    """An asperity at data symbols 1,000 to 1,150 and a phase step in its tail, or none.

    With a step no bit may reach the decoder wrong and unerased, and
    erasures may reach back as far as a fault or a declaration can from the
    asperity's first symbol. Without a step the sector is judged as the
    recovery target states, with no loss of lock.
    """
    rng = np.random.default_rng([DRAW_SEED, STEP_CLASS if blw else STEP_OFF_CLASS, seed])
    after_range = STEP_AFTER if blw else STEP_OFF_AFTER
    position = int(rng.integers(rv.ASPERITY_FIRST[0], rv.ASPERITY_FIRST[1] + 1))
    after = int(rng.integers(after_range[0], after_range[1] + 1))
    first = rv.DATA_START + position
    events = [(gl.EVENT_ASPERITY, first, first, st.TAIL_AMPLITUDE, rv.ASPERITY_RISE)]
    step_symbol = None
    if step is not None:
        step_symbol = first + after
        events.append((gl.EVENT_PHASE, step_symbol, step_symbol, step, 0.0))
    delay = sector_setup(stim, blw=blw)
    kind = "clean"
    if step is not None:
        kind = f"{'p' if step > 0 else 'm'}{int(round(abs(step) * 100)):03d}"
    name = f"{'step' if blw else 'stepoff'}{seed:05d}_{kind}"
    data, sector = st.draw_sector(rng, name, events)
    channel = sector.channel
    floor = gl.ASPERITY_END * ch.preamble_peak(channel.pw50, channel.amplitude)
    end = gr.asperity_end(first, st.TAIL_AMPLITUDE, floor, rv.ASPERITY_RISE, st.TAIL_TAU)
    judged = end + rv.RECOVERY_SYMBOLS + rv.RECOVERY_MARGIN
    every, some, flagged = st.asperity_faults(stim, sector, first)
    guard = stim.active.erase_guard
    text = (f"{name}: start {channel.phase:+.3f} UI, {channel.ppm:+.1f} ppm, asperity at data "
            f"symbol {position} (symbol {first}), ends at symbol {end}, modelled flags on beats "
            f"{flagged[0]} to {flagged[1]}")

    tag = stim.take_tag()
    stim.add("XWCLR")
    if step is None:
        earliest = min(first - rv.CLEAN_AHEAD, first - cm.LANES * (guard + 1) - delay)
        stim.note(f"{text}, no step, bits judged from symbol {judged}")
        for k, byte in enumerate(data):
            flags = int(k == 0) | int(k == SECTOR_DATA_BYTES - 1) << 1
            care = 0
            for lane in range(cm.LANES):
                symbol = rv.DATA_START + cm.LANES * k + lane
                if symbol < earliest or symbol >= judged:
                    care |= 1 << lane
            if rv.DATA_START + cm.LANES * k < judged:
                stim.add(f"XE {int(byte):02x} {care:02x} {flags:x} {tag:02x}")
            else:
                stim.add(f"XW {int(byte):02x} 00 {flags:x} {tag:02x}")
    else:
        allowed = gs.erasable_from(sector, first, delay, guard, SECTOR_DATA_BYTES)
        stim.note(f"{text}, step of {step:+.2f} UI at data symbol {step_symbol - rv.DATA_START} "
                  f"(symbol {step_symbol}), {after} symbols after the asperity starts, "
                  f"erasures allowed from symbol {gs.erase_start(first, delay, guard)}")
        gr.expect_written(stim, data, tag, False, allowed)
    rv.play_sector(stim, sector, delay, st.TAIL_TAU)
    stim.add("WXE 8000", 4000)
    stim.add("WXW 8000", 4000)
    stim.add("XWCHK 0 0 0")
    st.tail_status(stim, tag, every, some, clean=step is None)
    return dict(name=name, position=position, step=step, after=after, ppm=channel.ppm,
                start=channel.phase, first=first, end=end)


def step_draws(seeds, spread):
    """The listed draws, then spread ordinary draws of each step. Seed n takes step n mod 4."""
    steps = st.TAIL_STEPS_UI
    ordinary = range(spread * len(steps))
    return [(seed, steps[seed % len(steps)]) for seed in list(seeds) + list(ordinary)]


# TESTS
def test_asperity_lock_spread(stim, rng):
    """Asperities of the recovery target over the data, with no loss of lock after them.

    The listed draws come first, then one ordinary draw from each of
    LOCK_SPREAD equal slices of the asperity range. Each sector is played
    after its own register setup.
    """
    stim.sectors_done = 0
    stim.add("XREC")
    for seed in LOCK_SEEDS:
        lock_sector(stim, seed)
    for part in range(LOCK_SPREAD):
        lock_sector(stim, 1000 + part, part, LOCK_SPREAD)
    stim.add(f"XRECCHK {len(LOCK_SEEDS) + LOCK_SPREAD:x}")


def step_test(stim, seeds, spread, blw):
    stim.sectors_done = 0
    for seed, step in step_draws(seeds, spread):
        step_sector(stim, seed, step, blw)

    # Controls last, so the recovery monitor judges them alone
    stim.add("XREC")
    for draw in range(CONTROLS):
        step_sector(stim, 2000 + draw, None, blw)
    stim.add(f"XRECCHK {CONTROLS:x}")


def test_asperity_tail_step(stim, rng):
    """Steps of 0.35 and 0.5 UI either way 450 to 850 symbols after the asperity starts."""
    step_test(stim, STEP_SEEDS, STEP_SPREAD, blw=True)


def test_asperity_tail_step_blw_off(stim, rng):
    """As asperity_tail_step with the baseline loop off and steps 600 to 720 symbols after."""
    step_test(stim, (), STEP_OFF_SPREAD, blw=False)


TESTS = {
    "asperity_lock_spread": test_asperity_lock_spread,
    "asperity_tail_step": test_asperity_tail_step,
    "asperity_tail_step_blw_off": test_asperity_tail_step_blw_off,
}


def register(space):
    """Add the asperity lock and tail step tests to gen_top's table."""
    space["TESTS"].update(TESTS)
