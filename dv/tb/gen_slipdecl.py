import crb_model as cm
import gen_loops as gl
import gen_retry as gr

DECL_BYTES = 512
DATA_START = gl.LOCK_PREAMBLE + 32  # first data symbol after the preamble and mark
EVENT_DATA_SYMBOL = 1600  # far past beat 111, the earliest beat whose error can arm the threshold rule
STEPS_UI = (0.25, 0.4, 0.5, 0.6, 1.0)
RAMP_SYMBOLS = 800  # one symbol over 100 beats
CHANNEL_PHASE = 0.3
CHANNEL_PPM = 150.0

# FAULTS THAT FREEZE TIMING
# The dropout setting is that of the dropout loop test on this channel,
# whose ordinary beats reach an envelope of about 28. One full-scale code
# in a 4-beat window flags an overdrive from its first beats.
COAST_DROP = 0x00020006
COAST_SAT = 0x0401
COAST_OVERDRIVE = 3.0
COAST_SYMBOLS = 240  # 30 beats
COAST_STEP_UI = 0.5

# STATUS AND INTERRUPT FIELDS
SECT_SYNC_MISS = 1 << 9
SECT_SHORT = 1 << 10
SECT_FAULT = 1 << 13
SECT_LOCKED = 1 << 14
SECT_SATURATION = 1 << 16
SECT_ASPERITY = 1 << 17
SECT_DROPOUT = 1 << 18
SECT_LOL = 1 << 19
IRQ_SECTOR_DONE = 1 << 0
IRQ_FAULT = 1 << 4
IRQ_LOCK_LOST = 1 << 8
IRQ_ALL = 0x1FF


def erase_start(first_symbol, delay, guard):
    """The first symbol that a flag or declaration from first_symbol on can erase.

    A fault flags whole beats and the erasure guard widens them by guard
    beats. A declaration of loss of lock, which cannot come before the
    event, also erases the cm.LOL_REACH beats ahead of the first beat it
    flags. The decided symbols trail the front-end beats by the equalizer
    delay, so no bit ahead of that reach may be erased.
    """
    return first_symbol - cm.LANES * (max(guard, cm.LOL_REACH) + 1) - delay


def erasable_from(sector, first_symbol, delay, guard, data_bytes=DECL_BYTES):
    """Per data byte, the lanes on or after erase_start."""
    earliest = erase_start(first_symbol, delay, guard)
    masks = []
    for k in range(data_bytes):
        mask = 0
        for lane in range(cm.LANES):
            if sector.mark_end + 1 + cm.LANES * k + lane >= earliest:
                mask |= 1 << lane
        masks.append(mask)
    return masks


def decl_setup(stim):
    """Reset loop gains, lock and loss-of-lock settings, other faults quiet, no capture."""
    stim.write(gr.top.CTRL, 0)
    delay = gl.program_loops(gr.top_space, stim, timing=True, data_bytes=DECL_BYTES)
    for name in ("FLT_LOL", "FLT_MASK", "FLT_HOLDOFF", "TR_LOCK", "TR_GAIN_ACQ", "TR_GAIN_TRK"):
        stim.write(cm.OFFSETS[name], cm.reset_value(name))
    stim.commit()
    stim.write(gr.top.IRQ_STATUS, IRQ_ALL)
    stim.decl_sectors = 0
    return delay


def decl_sector(stim, rng, delay, name, events, first_symbol=None, kinds=0):
    """One live sector with a timing event, counted against the written data.

    Either the loop pulls the event in and every bit is right, or loss of
    lock is declared and the bits from the declaration on are erased, so no
    wrong bit may reach the decoder unerased. Nothing ahead of the event may
    be erased. The loss-of-lock kind and its interrupt are read back for the
    log only, because either outcome is legal. A sector without an event
    (first_symbol None) must keep lock with no erasure and no loss of lock.
    """
    channel = gl.Channel(phase=CHANNEL_PHASE, ppm=CHANNEL_PPM, seed=int(rng.integers(1, 1 << 30)),
                         events=events)
    data = gr.top.random_data(rng, DECL_BYTES)
    sector = gl.loop_sector(rng, name, data, channel)
    if sector.mark_end + 1 != DATA_START:
        raise cm.ModelError(f"{name}: data start at symbol {sector.mark_end + 1}, not {DATA_START}")
    tag = stim.take_tag()
    clean = first_symbol is None
    guard = stim.active.erase_guard
    if clean:
        allowed = [0] * DECL_BYTES
        stim.note(f"{name}: no event")
    else:
        allowed = erasable_from(sector, first_symbol, delay, guard)
        stim.note(f"{name}: events {events}, erasures allowed from symbol "
                  f"{erase_start(first_symbol, delay, guard)}")

    stim.add("XWCLR")
    gr.expect_written(stim, data, tag, False, allowed)
    gr.play_closed(stim, sector, delay)
    stim.add("WXW 8000", 8000)
    stim.add("XWCHK 0 0 0")
    stim.decl_sectors += 1

    # Status
    status = tag | gr.top.SECT_SYNC_FOUND | kinds
    mask = (0xFF | gr.top.SECT_SYNC_FOUND | SECT_SYNC_MISS | SECT_SHORT | cm.SECT_REPLAY
            | SECT_SATURATION | SECT_ASPERITY | SECT_DROPOUT)
    irq = IRQ_SECTOR_DONE
    irq_mask = IRQ_ALL & ~IRQ_LOCK_LOST & ~IRQ_FAULT
    if clean:
        status |= SECT_LOCKED
        mask |= SECT_LOCKED | SECT_LOL | SECT_FAULT
        irq_mask = IRQ_ALL
    elif kinds:
        status |= SECT_FAULT
        mask |= SECT_FAULT
        irq |= IRQ_FAULT
        irq_mask |= IRQ_FAULT
    stim.poll(gr.top.SECT_STATUS, status, mask, timeout=4000)
    stim.read(gr.top.SECT_BYTES, DECL_BYTES)
    stim.read(gr.top.CNT_SECTORS, stim.decl_sectors)
    stim.read(gr.top.IRQ_STATUS, irq, irq_mask)

    # Outcome for the log
    stim.add(f"RRANGE {gr.top.SECT_STATUS:03x} 0 {SECT_LOL:x} {SECT_LOL:x}", 4)
    stim.add(f"RRANGE {gr.top.IRQ_STATUS:03x} 0 {IRQ_LOCK_LOST:x} {IRQ_LOCK_LOST:x}", 4)
    stim.write(gr.top.IRQ_STATUS, IRQ_ALL)
    stim.read(gr.top.IRQ_STATUS, 0)


def test_slip_declared(stim, rng):
    """Phase steps and a one-symbol ramp in the data of live sectors at the reset settings."""
    delay = decl_setup(stim)
    decl_sector(stim, rng, delay, "no_slip", [])
    for size in STEPS_UI:
        for sign in (1.0, -1.0):
            name = f"step_{'p' if sign > 0 else 'm'}{int(round(size * 100)):03d}"
            first = DATA_START + EVENT_DATA_SYMBOL
            events = [(gl.EVENT_PHASE, first, first, sign * size, 0.0)]
            decl_sector(stim, rng, delay, name, events, first)
    for sign in (1.0, -1.0):
        first = DATA_START + EVENT_DATA_SYMBOL
        events = [(gl.EVENT_PHASE, first, first + RAMP_SYMBOLS, sign, 0.0)]
        decl_sector(stim, rng, delay, f"ramp_{'p' if sign > 0 else 'm'}100", events, first)


def test_slip_after_coast(stim, rng):
    """A half-UI step while a dropout or an overdrive freezes timing, after the fault alone."""
    delay = decl_setup(stim)
    stim.write(cm.OFFSETS["FLT_DROP"], COAST_DROP)
    stim.write(cm.OFFSETS["FLT_SAT"], COAST_SAT)
    stim.commit()
    first = DATA_START + EVENT_DATA_SYMBOL
    last = first + COAST_SYMBOLS - 1
    middle = first + COAST_SYMBOLS // 2
    faults = (("dropout", 0.0, SECT_DROPOUT), ("overdrive", COAST_OVERDRIVE, SECT_SATURATION))
    for kind, factor, bit in faults:
        for sign in (0.0, 1.0, -1.0):
            events = [(gl.EVENT_GAIN, first, last, factor, 0.0)]
            name = f"coast_{kind}"
            if sign:
                events.append((gl.EVENT_PHASE, middle, middle, sign * COAST_STEP_UI, 0.0))
                name += f"_{'p' if sign > 0 else 'm'}050"
            decl_sector(stim, rng, delay, name, events, first, kinds=bit)


TESTS = {
    "slip_declared": test_slip_declared,
    "slip_after_coast": test_slip_after_coast,
}


def register(space):
    """Add the slip declaration tests to gen_top's table."""
    space["TESTS"].update(TESTS)
