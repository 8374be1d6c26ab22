import gen_coast as gc
import gen_loops as gl
import gen_recover as rv
import gen_retry as gr
import gen_slipdecl as gs
import gen_slipsweep as ss
import gen_sliptail as st

PEAK = gl.PEAK_PHASE

# HALF-UI STEPS
HALF_DRAWS = 28

# SLIP IN AN ASPERITY TAIL
TAIL_DRAWS_PER_STEP = 4
TAIL_CLEAN_DRAWS = 4

# GUARDS
GUARD_DRAWS = 12
GUARD_NOISY_DRAWS = 4
RECOVERY_DRAWS = 16


# TESTS
def test_slip_half_ui_peak(stim, rng):
    """Steps of half a UI either way at data symbols 1,200 to 2,400, sampled at the peaks."""
    delay = rv.reset_setup(stim, blw=False, adapt_start=None, phase=PEAK)
    for draw in range(HALF_DRAWS):
        step = st.HALF_STEPS_UI[draw % len(st.HALF_STEPS_UI)]
        name = f"half_{'p' if step > 0 else 'm'}050_{draw:02d}"
        position = int(rng.integers(st.HALF_FIRST[0], st.HALF_FIRST[1] + 1))
        first = rv.DATA_START + position
        data, sector = st.draw_sector(rng, name, [(gl.EVENT_PHASE, first, first, step, 0.0)], PEAK)
        ss.unflagged(stim, sector)
        guard = stim.active.erase_guard
        allowed = gs.erasable_from(sector, first, delay, guard, st.SECTOR_DATA_BYTES)
        stim.note(f"{name}: start {sector.channel.phase - PEAK:+.3f} UI from the peak, "
                  f"{sector.channel.ppm:+.1f} ppm, step of {step:+.2f} UI at data symbol "
                  f"{position} (symbol {first}), erasures allowed from symbol "
                  f"{gs.erase_start(first, delay, guard)}")
        ss.judged_sector(stim, delay, data, sector, allowed, lost=True)


def test_slip_asperity_tail_peak(stim, rng):
    """Steps of 0.35 and 0.5 UI either way in the tail of a 40-code asperity, sampled at the peaks.

    The clean sectors come last, so the recovery monitor judges them alone.
    """
    delay = rv.reset_setup(stim, blw=True, adapt_start=0, phase=PEAK)
    for draw in range(TAIL_DRAWS_PER_STEP):
        for step in st.TAIL_STEPS_UI:
            name = f"tail_{'p' if step > 0 else 'm'}{int(round(abs(step) * 100)):03d}_{draw}"
            st.tail_sector(stim, rng, delay, name, step, PEAK)
    stim.add("XREC")
    for draw in range(TAIL_CLEAN_DRAWS):
        st.tail_sector(stim, rng, delay, f"tail_clean_{draw}", None, PEAK)
    stim.add(f"XRECCHK {TAIL_CLEAN_DRAWS:x}")


def test_lol_clean_guard_peak(stim, rng):
    """Clean sectors at up to 200 ppm from up to 0.5 UI off the peak, never declared lost.

    The sectors at 0.6 codes of noise are also held to the lock rule.
    """
    delay = rv.reset_setup(stim, blw=False, adapt_start=None, phase=PEAK)
    draws = [ss.NOISE_CODES] * GUARD_DRAWS + [ss.GUARD_NOISY_CODES] * GUARD_NOISY_DRAWS
    for index, noise in enumerate(draws):
        name = f"guard{index}_n{int(round(noise * 10)):02d}"
        ppm = float(rng.uniform(-ss.GUARD_PPM, ss.GUARD_PPM))
        data, sector = ss.draw_sector(stim, rng, name, ppm, noise, [],
                                      check_lock=noise == ss.NOISE_CODES, phase=PEAK)
        stim.note(f"{name}: start {sector.channel.phase - PEAK:+.3f} UI from the peak, "
                  f"{ppm:+.1f} ppm, {noise:.1f} codes of noise, no step")
        ss.judged_sector(stim, delay, data, sector, [0] * st.SECTOR_DATA_BYTES, lost=False)


def test_asperity_recovery_peak(stim, rng):
    """Asperities of 40 codes decaying over 300 symbols, baseline loop on, sampled at the peaks.

    Every sector is held to the recovery target and must not lose lock.
    """
    delay = rv.reset_setup(stim, blw=True, adapt_start=0, phase=PEAK)
    stim.add("XREC")
    for draw in range(RECOVERY_DRAWS):
        rv.recovery_sector(stim, rng, delay, f"ta40_{draw:02d}", rv.BLW_ON_AMPLITUDE,
                           rv.BLW_ON_TAU, PEAK)
        stim.read(gr.top.SECT_STATUS, 0, gs.SECT_LOL)
    stim.add(f"XRECCHK {RECOVERY_DRAWS:x}")


def test_coast_no_false_lol_peak(stim, rng):
    """The harmless coasts of coast_no_false_lol, sampled at the transition peaks."""
    gc.test_coast_no_false_lol(stim, rng, PEAK)


TESTS = {
    "slip_half_ui_peak": test_slip_half_ui_peak,
    "slip_asperity_tail_peak": test_slip_asperity_tail_peak,
    "lol_clean_guard_peak": test_lol_clean_guard_peak,
    "asperity_recovery_peak": test_asperity_recovery_peak,
    "coast_no_false_lol_peak": test_coast_no_false_lol_peak,
}


def register(space):
    """Add the tests on the peak operating point to gen_top's table."""
    space["TESTS"].update(TESTS)
