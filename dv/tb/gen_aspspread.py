import numpy as np

import channel as ch
import crb_model as cm
import gen_loops as gl
import gen_recover as rv
import gen_retry as gr
import gen_slipdecl as gs

SECTOR_DATA_BYTES = rv.SECTOR_DATA_BYTES
AMPLITUDE = 40.0  # codes
TAU = 300.0  # symbols
START_PHASE = 0.5  # UI either way
SPREAD_PPM = 200.0  # either way
OPERATING_POINTS = (("mid", 0.0), ("peak", gl.PEAK_PHASE))

# SPREAD SECTORS
SPREAD_FIRST = (350, 770)  # data symbols
SPREAD_SECTORS = 24

# RETIMED PASSES
# Operating point, data symbol of the asperity and disk offset of each capture
RETIMED_CASES = (
    ("mid", 768, -119.0),
    ("mid", 766, -112.0),
    ("mid", 768, -126.0),
    ("mid", 764, -131.0),
    ("mid", 770, -104.0),
    ("mid", 735, -40.0),
    ("peak", 768, -119.0),
    ("peak", 766, -112.0),
    ("peak", 762, -142.0),
    ("peak", 770, -96.0),
    ("peak", 735, -40.0),
    ("peak", 516, -196.0),
)


def strata(rng, low, high, count):
    """One draw from each of count equal slices of [low, high], in order."""
    width = (high - low) / count
    return [low + width * (k + float(rng.uniform())) for k in range(count)]


def asperity_sector(rng, name, position, ppm, operating_phase):
    """Written data and the modelled sector of one asperity case, with its judged symbols."""
    first = rv.DATA_START + position
    events = [(gl.EVENT_ASPERITY, first, first, AMPLITUDE, rv.ASPERITY_RISE)]
    start = float(rng.uniform(-START_PHASE, START_PHASE))
    channel = gl.Channel(phase=operating_phase + start, ppm=ppm,
                         seed=int(rng.integers(1, 1 << 30)), events=events)
    channel.snr_db = rv.noise_snr_db(rv.ASPERITY_NOISE_CODES)
    data = gr.top.random_data(rng, SECTOR_DATA_BYTES)
    sector = gl.loop_sector(rng, name, data, channel, pad=rv.SECTOR_PAD)
    if sector.mark_end + 1 != rv.DATA_START:
        raise cm.ModelError(f"{name}: data start at symbol {sector.mark_end + 1}, "
                            f"not {rv.DATA_START}")
    floor = gl.ASPERITY_END * ch.preamble_peak(channel.pw50, channel.amplitude)
    end = gr.asperity_end(first, AMPLITUDE, floor, rv.ASPERITY_RISE, TAU)
    judged = end + rv.RECOVERY_SYMBOLS + rv.RECOVERY_MARGIN
    if judged + 256 > rv.DATA_START + cm.LANES * SECTOR_DATA_BYTES:
        raise cm.ModelError(f"{name}: the asperity ends too late in the sector")
    return data, sector, start, first, end, judged


def expect_recovered(stim, data, tag, first, judged, replay):
    """Decoder beats judged as the recovery target states.

    Bits up to CLEAN_AHEAD symbols before the asperity must be right. The
    byte that holds the judged symbol is judged on its later lanes for the
    written bits alone, and every later byte for bits and erasures.
    """
    for k, byte in enumerate(data):
        care = 0
        for lane in range(cm.LANES):
            symbol = rv.DATA_START + cm.LANES * k + lane
            if symbol < first - rv.CLEAN_AHEAD or symbol >= judged:
                care |= 1 << lane
        flags = int(k == 0) | int(k == SECTOR_DATA_BYTES - 1) << 1 | int(replay) << 2
        if rv.DATA_START + cm.LANES * k < judged:
            stim.add(f"XE {int(byte):02x} {care:02x} {flags:x} {tag:02x}")
        else:
            stim.add(f"XW {int(byte):02x} 00 {flags:x} {tag:02x}")


def log_status(stim):
    stim.add(f"RRANGE {gr.top.SECT_STATUS:03x} 0 {gl.ALL:x} {gl.ALL:x}", 4)


def live_done(stim, tag):
    """Every byte framed after the mark and no loss of lock, with the status logged."""
    stim.sectors_done += 1
    stim.poll(gr.top.SECT_STATUS, tag | gr.top.SECT_SYNC_FOUND,
              0xFF | gr.top.SECT_SYNC_FOUND | gs.SECT_SYNC_MISS | gs.SECT_SHORT | cm.SECT_REPLAY,
              timeout=4000)
    log_status(stim)
    stim.read(gr.top.SECT_STATUS, 0, gs.SECT_LOL)
    stim.read(gr.top.SECT_BYTES, SECTOR_DATA_BYTES)
    stim.read(gr.top.CNT_SECTORS, stim.sectors_done)
    stim.read(gr.top.IRQ_STATUS, 0, gs.IRQ_LOCK_LOST)
    stim.write(gr.top.IRQ_STATUS, gs.IRQ_ALL)


# TESTS
def test_asperity_spread_recovery(stim, rng):
    """Asperities of 40 codes at data symbols 350 to 770 at both operating points.

    The positions of the 24 sectors are drawn one from each of 24 equal
    slices of the range, and the slices alternate between the two
    operating points, so each covers the range every 35 symbols. The
    offsets are drawn the same way from 12 slices of -200 to +200 ppm per
    point, in shuffled order.
    """
    positions = strata(rng, SPREAD_FIRST[0], SPREAD_FIRST[1], SPREAD_SECTORS)
    count = SPREAD_SECTORS // len(OPERATING_POINTS)
    done = 0
    stim.add("XREC")
    for index, (point, operating_phase) in enumerate(OPERATING_POINTS):
        delay = rv.reset_setup(stim, blw=True, adapt_start=0, phase=operating_phase)
        stim.sectors_done = done
        offsets = strata(rng, -SPREAD_PPM, SPREAD_PPM, count)
        rng.shuffle(offsets)
        for draw in range(count):
            position = int(round(positions[len(OPERATING_POINTS) * draw + index]))
            name = f"{point}{draw:02d}"
            data, sector, start, first, end, judged = asperity_sector(
                rng, name, position, offsets[draw], operating_phase)
            stim.note(f"{name}: {point} operating point, start {start:+.3f} UI, "
                      f"{offsets[draw]:+.0f} ppm, asperity at data symbol {position} "
                      f"(symbol {first}), ends at symbol {end}, bits judged from symbol {judged}")
            tag = stim.take_tag()
            stim.add("XWCLR")
            expect_recovered(stim, data, tag, first, judged, False)
            rv.play_sector(stim, sector, delay, TAU)
            stim.add("WXE 8000", 4000)
            stim.add("WXW 8000", 4000)
            stim.add("XWCHK 0 0 0")
            live_done(stim, tag)
        done = stim.sectors_done
    stim.add(f"XRECCHK {SPREAD_SECTORS:x}")


def test_asperity_spread_retimed(stim, rng):
    """Retimed passes of asperity sectors captured near data symbol 768 and -119 ppm.

    The live pass of each capture is logged and not judged. Its retimed pass
    must deliver every byte, post no loss of lock and meet the recovery
    target: decoder bits as in the live test, and from 64 symbols after the
    asperity ends the tentative decisions right and the sampling phase
    within the lock tolerance of its settled value, both judged by the
    replay lock monitor. That monitor aligns the decisions at the best
    offset within 8 symbols, where the live recovery monitor takes the
    settled phase.
    """
    delay = None
    current = None
    for index, (point, position, ppm) in enumerate(RETIMED_CASES):
        operating_phase = dict(OPERATING_POINTS)[point]
        if point != current:
            delay = rv.reset_setup(stim, blw=True, adapt_start=0, phase=operating_phase)
            stim.write(cm.ALT_TR_MODE, cm.TR_MODE_RETIMED)
            stim.commit()
            stim.write(gr.top.CTRL, gr.CAPTURE_EN | gr.AUTO_RELEASE)
            current = point
        name = f"retimed_{point}{index}"
        data, sector, start, first, end, judged = asperity_sector(rng, name, position, ppm,
                                                                  operating_phase)
        # The replay lock monitor compares the tentative decisions from the
        # lock symbol up to the preamble length, so it is given the first
        # symbol of the target and the whole sector instead.
        sector.lock_from = end + rv.RECOVERY_SYMBOLS
        sector.preamble = len(sector.bits)
        stim.note(f"{name}: {point} operating point, start {start:+.3f} UI, {ppm:+.0f} ppm, "
                  f"asperity at data symbol {position} (symbol {first}), ends at symbol {end}, "
                  f"bits judged from symbol {judged}")

        # Live pass, logged only
        tag = stim.take_tag()
        stim.add("XWCLR")
        gr.expect_written(stim, data, tag, False, [0xFF] * SECTOR_DATA_BYTES)
        rv.play_sector(stim, sector, delay, TAU)
        stim.add("WXW 8000", 4000)
        stim.add("XWCHK ffff ffff 0")
        stim.poll(gr.top.SECT_STATUS, tag | gr.top.SECT_SYNC_FOUND,
                  0xFF | gr.top.SECT_SYNC_FOUND | gs.SECT_SYNC_MISS | cm.SECT_REPLAY, timeout=4000)
        log_status(stim)
        stim.write(gr.top.IRQ_STATUS, gs.IRQ_ALL)

        # Retimed pass
        stim.add("XWCLR")
        expect_recovered(stim, data, tag, first, judged, True)
        stim.add("XRPLLOCK")
        gr.command(stim, gr.REPLAY, tag)
        stim.read(gr.top.BUF_ERR, 0)
        stim.add("WXE 8000", 4000)
        stim.add("WXW 8000", 4000)
        stim.add("XWCHK 0 0 0")
        stim.add("XRPLLOCKCHK")
        stim.poll(gr.top.SECT_STATUS, tag | cm.SECT_REPLAY, 0xFF | cm.SECT_REPLAY, timeout=4000)
        log_status(stim)
        done = tag | gr.top.SECT_SYNC_FOUND | cm.SECT_REPLAY | gr.SECT_RETIMED
        stim.read(gr.top.SECT_STATUS, done, 0xFF | gr.top.SECT_SYNC_FOUND | gs.SECT_SYNC_MISS
                  | gs.SECT_SHORT | cm.SECT_REPLAY | gr.SECT_RETIMED | cm.SECT_ABORT | gs.SECT_LOL)
        stim.read(gr.top.SECT_BYTES, SECTOR_DATA_BYTES)
        stim.read(gr.top.IRQ_STATUS, 0, gs.IRQ_LOCK_LOST)
        stim.write(gr.top.IRQ_STATUS, gs.IRQ_ALL)
        gr.buffer_is(stim, gr.HELD, tag)
    stim.add(f"XLIVE {len(RETIMED_CASES):x}")


TESTS = {
    "asperity_spread_recovery": test_asperity_spread_recovery,
    "asperity_spread_retimed": test_asperity_spread_retimed,
}


def register(space):
    """Add the spread asperity recovery tests to gen_top's table."""
    space["TESTS"].update(TESTS)
