import argparse
import dataclasses
import multiprocessing
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "model"))

import channel as ch  # noqa: E402
import crb_model as cm  # noqa: E402
from crb_model import (  # noqa: E402
    ALT_ERASE_GUARD, ALT_FE_GAIN, ALT_FE_OFFSET, ALT_SYNC_TOL, BUF_CMD, BUF_ERR, BUF_STATUS,
    CNT_CMD_ERR, CNT_FAULT, CNT_LATE_START, CNT_REPLAY, CNT_SECTORS, CNT_SHORT, CNT_SYNC_MISS,
    COMMIT, CTRL, EQ_COEF0, EQ_TARGET, ERASE_GUARD, FE_GAIN, FE_OFFSET, FLT_AUTOLOCK, FLT_MASK,
    FLT_SAT, ID, IRQ_ENABLE, IRQ_STATUS, QUIET_FAULTS, RB_BASELINE, RB_COEF0, RB_FREQ, RB_GAIN,
    RB_PHASE, SECTOR_BYTES, SECT_BYTES, SECT_STATUS, SECT_SYNC_POS, STATUS, SYNC_CTRL, SYNC_PATTERN,
    SYNC_WIN_LEN, SYNC_WIN_START, TR_CTRL, TR_FREQ, TR_GAIN_ACQ, TR_PHASE, TR_SWITCH, TR_ZPS_TARGET,
    VIT_CTRL, VIT_MASK,
)

# CHANNEL
RESPONSE = (1.0, 0.4, -0.1)
HIGH_SNR_DB = 30.0
EQ_DELAY = 3  # symbols, reset FIR
SEED = 20261220
TAG_WRAP_SECTORS = 260

# TR_CTRL FIELDS
TR_LOOP_EN = 1 << 0
TR_ZPS_EN = 1 << 1

# Register fields of the main path, as model settings.
SETTING_FIELDS = {
    FE_GAIN: lambda s, v: setattr(s, "fe_gain", v & 0x3FF),
    FE_OFFSET: lambda s, v: setattr(s, "fe_offset", v & 0x3FF),
    EQ_TARGET: lambda s, v: setattr(s, "target", cm.target_from_word(v)),
    VIT_MASK: lambda s, v: setattr(s, "vit_mask", v & 0xFFFF),
    VIT_CTRL: lambda s, v: setattr(s, "vit_bm_shift", v & 0x7),
    SYNC_PATTERN: lambda s, v: setattr(s, "sync_pattern", v),
    SYNC_WIN_START: lambda s, v: setattr(s, "sync_win_start", v & 0xFFFF),
    SYNC_WIN_LEN: lambda s, v: setattr(s, "sync_win_len", v & 0xFFFF),
    SECTOR_BYTES: lambda s, v: setattr(s, "sector_bytes", v & 0x1FFF),
    ERASE_GUARD: lambda s, v: setattr(s, "erase_guard", v & 0xF),
    ALT_FE_GAIN: lambda s, v: setattr(s, "alt_fe_gain", v & 0x3FF),
    ALT_FE_OFFSET: lambda s, v: setattr(s, "alt_fe_offset", v & 0x3FF),
    ALT_SYNC_TOL: lambda s, v: setattr(s, "alt_sync_tol", v & 0x7),
    ALT_ERASE_GUARD: lambda s, v: setattr(s, "alt_erase_guard", v & 0xF),
}


def set_sync_ctrl(settings, value):
    settings.sync_len = value & 0x3F
    settings.sync_tol = (value >> 8) & 0x7


def set_coef(settings, tap, value):
    coef = list(settings.eq_coef)
    coef[tap] = value & 0x3FF
    settings.eq_coef = tuple(coef)


SETTING_FIELDS[SYNC_CTRL] = set_sync_ctrl
for _tap in range(10):
    SETTING_FIELDS[EQ_COEF0 + 4 * _tap] = lambda s, v, t=_tap: set_coef(s, t, v)

# STATUS FIELDS
SECT_SYNC_FOUND = 1 << 8
SECT_SYNC_MISS = 1 << 9
SECT_SHORT = 1 << 10
SECT_LATE = 1 << 11
SECT_LOCKED = 1 << 14
IRQ_SECTOR_DONE = 1 << 0
IRQ_SYNC_MISS = 1 << 1
IRQ_SHORT = 1 << 2
IRQ_LATE_START = 1 << 3
IRQ_FAULT = 1 << 4
IRQ_LOCK_LOST = 1 << 8
IRQ_ALL = 0x1FF
ALL = 0xFFFFFFFF


# SECTORS
@dataclasses.dataclass
class Sector:
    """One written sector: its bits, its ADC codes and what to check."""

    data: np.ndarray
    bits: np.ndarray
    codes: np.ndarray  # (beats, 8)
    mark_end: int  # written symbol of the last mark bit
    check_data: bool = True


def make_sector(
    rng,
    data,
    preamble=64,
    pattern=0xDDE14975,
    length=32,
    snr_db=None,
    mark_errors=0,
    with_mark=True,
    pad=24,
    overdrive=None,
    cut_symbols=None,
    check_data=True,
):
    """Written bits and ADC codes of a sector as the head model delivers them."""
    data = np.asarray(data, dtype=np.uint8)
    bits, mark_end = ch.sector_layout(data, preamble, pattern, length if with_mark else 0, pad)
    if not with_mark:
        mark_end = -1
    if mark_errors:
        flip = rng.choice(length, size=mark_errors, replace=False)
        bits[preamble + flip] ^= 1
    if cut_symbols is not None:
        bits = bits[:cut_symbols]
    total = -(-len(bits) // cm.LANES) * cm.LANES
    bits = np.concatenate((bits, np.resize(np.array(ch.PREAMBLE_UNIT, dtype=np.uint8), total - len(bits))))
    history = np.resize(np.array(ch.PREAMBLE_UNIT, dtype=np.uint8), 8)
    signal = ch.response_output(bits, RESPONSE, history)
    if overdrive is not None:
        first, last, factor = overdrive
        signal[first:last] *= factor
    sigma = ch.noise_sigma(RESPONSE, snr_db) if snr_db is not None else 0.0
    codes = ch.adc_codes(signal, rng, sigma).reshape(-1, cm.LANES)
    return Sector(data, bits, codes, mark_end, check_data)


def random_data(rng, count):
    return rng.integers(0, 256, size=count, dtype=np.uint8)


# STIMULUS FILE
class Stim:
    def __init__(self, name):
        self.name = name
        self.lines = []
        self.clocks = 0
        self.active = cm.Settings()
        self.shadow = cm.Settings()
        self.next_tag = 0
        self.counts = dict(sectors=0, miss=0, short=0, late=0)
        self.irq = 0
        self.last_status = None
        self.centre = 0.0  # operating point of the programmed FIR table, UI

    # Commands
    def add(self, line, clocks=0):
        self.lines.append(line)
        self.clocks += clocks

    def note(self, text):
        self.add(f"NOTE {text}")

    def write(self, addr, value, strb=0xF, error=False):
        self.add(f"{'WE' if error else 'W'} {addr:03x} {value & ALL:08x} {strb:x}", 4)
        if not error and strb == 0xF and addr in SETTING_FIELDS:
            SETTING_FIELDS[addr](self.shadow, value)

    def read(self, addr, value, mask=ALL):
        self.add(f"R {addr:03x} {value & ALL:08x} {mask & ALL:08x}", 4)

    def read_error(self, addr):
        self.add(f"RE {addr:03x}", 4)

    def poll(self, addr, value, mask=ALL, timeout=2000):
        self.add(f"P {addr:03x} {value & ALL:08x} {mask & ALL:08x} {timeout:x}", timeout)

    def wait(self, clocks):
        self.add(f"C {clocks:x}", clocks)

    def commit(self):
        self.write(COMMIT, 1)
        self.poll(COMMIT, 0, 1)
        self.active = dataclasses.replace(self.shadow)

    def take_tag(self):
        tag = self.next_tag
        self.next_tag = (tag + 1) % cm.TAG_MOD
        return tag

    def quiet_faults(self):
        for addr, value in QUIET_FAULTS:
            self.write(addr, value)
        self.commit()

    def reset(self, clocks=3):
        self.add(f"RST {clocks:x}", clocks + 3)
        self.active = cm.Settings()
        self.shadow = cm.Settings()
        self.next_tag = 0
        self.counts = dict(sectors=0, miss=0, short=0, late=0)
        self.irq = 0

    # Sectors
    def segment(self, parts, lead=10, tail=12, emit_lead=True, decisions=False):
        """Play sectors and gaps as one stream and queue the model's decoder beats.

        parts is a list of Sector (gate high for all its beats), ("low", n)
        and ("high", codes) items. The stream starts after lead idle clocks
        and ends with tail idle clocks.
        """
        gate = [np.zeros(lead, dtype=bool)]
        codes = [np.zeros((lead, cm.LANES), dtype=np.int64)]
        sectors = []
        for part in parts:
            if isinstance(part, Sector):
                sectors.append((sum(len(g) for g in gate), part))
                gate.append(np.ones(len(part.codes), dtype=bool))
                codes.append(part.codes)
            elif part[0] == "low":
                gate.append(np.zeros(part[1], dtype=bool))
                codes.append(np.zeros((part[1], cm.LANES), dtype=np.int64))
            else:
                gate.append(np.ones(len(part[1]), dtype=bool))
                codes.append(np.asarray(part[1], dtype=np.int64))
        gate.append(np.zeros(tail, dtype=bool))
        codes.append(np.zeros((tail, cm.LANES), dtype=np.int64))
        gate = np.concatenate(gate)
        codes = np.concatenate(codes)

        sequence = cm.sequence(gate, self.next_tag)
        results, _ = cm.main_path(codes, sequence.sideband(), self.active)
        starts = np.flatnonzero(sequence.sos)
        self.next_tag = (self.next_tag + len(starts)) % cm.TAG_MOD

        # Expected tentative decisions, queued ahead of their sector.
        if decisions:
            for result in results:
                written = self.written_for(result, sectors)
                count = result.last_beat - result.first_beat + 1
                for beat in range(count):
                    value = mask = 0
                    for lane in range(cm.LANES):
                        symbol = cm.LANES * beat + lane
                        if symbol >= cm.LANES:
                            value |= int(written[symbol - EQ_DELAY]) << lane
                            mask |= 1 << lane
                    self.add(f"T {value:02x} {mask:02x}")

        # Decoder beats and statuses from the model.
        for result in results:
            frame = result.frame
            for k in range(len(frame.first)):
                nrz = int(ch.bits_to_bytes(frame.nrz[k])[0])
                erasure = int(ch.bits_to_bytes(frame.erasure[k])[0])
                flags = int(frame.first[k]) | int(frame.last[k]) << 1 | int(result.replay) << 2
                self.add(f"E {nrz:02x} {erasure:02x} {flags:x} {result.tag:02x}")
            self.count(result)

        # Stream.
        if emit_lead:
            self.add(f"I {lead:x}", lead)
        for clock in range(lead, len(gate) - tail):
            self.add(f"B {int(gate[clock]):x} {cm.adc_word(codes[clock]):012x}", 1)
        self.add(f"I {tail:x}", tail)
        self.counts["late"] += len(sequence.late_events)
        if sequence.late_events:
            self.irq |= IRQ_LATE_START
        self.check_written(results, sectors)
        return results, sequence

    def written_for(self, result, sectors):
        """Written bits of the sector a result came from, from its first kept beat."""
        for start, sector in sectors:
            end = start + len(sector.codes)
            if start <= result.first_beat < end:
                return sector.bits[cm.LANES * (result.first_beat - start) :]
        raise cm.ModelError("result outside every written sector")

    def check_written(self, results, sectors):
        """The model must hand back the written data where the test says so."""
        for result in results:
            for start, sector in sectors:
                if not start <= result.first_beat < start + len(sector.codes):
                    continue
                if not sector.check_data:
                    continue
                dropped = cm.LANES * (result.first_beat - start)
                frame = result.frame
                want = sector.mark_end - dropped + EQ_DELAY
                if frame.position != want:
                    raise cm.ModelError(
                        f"{self.name}: model finds the mark at {frame.position}, written at {want}"
                    )
                got = frame.nrz.reshape(-1)[: frame.delivered_bits]
                written = ch.bytes_to_bits(sector.data)[: frame.delivered_bits]
                if not np.array_equal(got, written) or frame.erasure.reshape(-1)[: frame.delivered_bits].any():
                    raise cm.ModelError(f"{self.name}: model data differ from the written data")

    def count(self, result):
        frame = result.frame
        self.counts["sectors"] += 1
        status = result.tag
        # Every completed sector, sync miss included, counts in CNT_SECTORS
        # and sets SECTOR_DONE.
        self.irq |= IRQ_SECTOR_DONE
        if frame.found:
            status |= SECT_SYNC_FOUND
        if frame.miss:
            status |= SECT_SYNC_MISS
            self.counts["miss"] += 1
            self.irq |= IRQ_SYNC_MISS
        if frame.short:
            status |= SECT_SHORT
            self.counts["short"] += 1
            self.irq |= IRQ_SHORT
        if result.late:
            status |= SECT_LATE
        self.last_status = (status, frame)

    def wait_sectors(self, timeout=None):
        """Wait for every decoder beat and for the sector counter."""
        self.add(f"WD {timeout or 20000:x}", 400)
        self.poll(CNT_SECTORS, self.counts["sectors"], ALL, 2000)

    def check_status(self, fault_mask=0):
        """Registers of the last completed sector and the counters."""
        status, frame = self.last_status
        # The timing lock bit is not modelled with the loop disabled.
        self.read(SECT_STATUS, status, ALL & ~SECT_LOCKED & ~fault_mask)
        self.read(SECT_SYNC_POS, 0 if frame.miss else frame.position, 0 if frame.miss else ALL)
        self.read(SECT_BYTES, len(frame.first))
        self.read(CNT_SECTORS, self.counts["sectors"])
        self.read(CNT_SYNC_MISS, self.counts["miss"])
        self.read(CNT_SHORT, self.counts["short"])
        self.read(CNT_LATE_START, self.counts["late"])
        if not fault_mask:
            self.read(CNT_FAULT, 0)
        self.read(STATUS, (self.next_tag << 8) | 0x2, 0xFF1F)

    def check_irq(self, extra_mask=0):
        """Interrupt status against the events so far, then clear it."""
        mask = IRQ_ALL & ~IRQ_LOCK_LOST & ~extra_mask
        self.read(IRQ_STATUS, self.irq, mask)
        self.write(IRQ_STATUS, IRQ_ALL & ~IRQ_LOCK_LOST)
        self.read(IRQ_STATUS, 0, mask)
        self.irq = 0

    def text(self):
        budget = 2 * self.clocks + 20000
        return "\n".join([f"BUDGET {budget:x}"] + self.lines + ["END", ""])


def set_bytes(stim, count):
    stim.write(SECTOR_BYTES, count)
    stim.commit()


def one_sector(stim, sector, fault_mask=0, irq_mask=0):
    stim.segment([sector])
    stim.wait_sectors()
    stim.check_status(fault_mask)
    stim.check_irq(irq_mask)


# TESTS
def test_random_sectors(stim, rng):
    stim.quiet_faults()
    stim.write(IRQ_ENABLE, IRQ_ALL & ~IRQ_LOCK_LOST)
    # The last two sectors turn the phase word steadily up and down. The
    # head model samples at a fixed phase, so only the slew checker sees it.
    for snr, freq in ((None, 0), (None, 0), (HIGH_SNR_DB, 0x60000), (HIGH_SNR_DB, 0xA0000)):
        count = int(rng.integers(200, 600))
        stim.write(TR_FREQ, freq)
        stim.write(TR_PHASE, 0x50 if freq else 0)
        set_bytes(stim, count)
        stim.note(f"sector of {count} bytes, SNR {snr}, TR_FREQ 0x{freq:05x}")
        preamble = int(rng.integers(8, 17)) * 8
        stim.segment([make_sector(rng, random_data(rng, count), preamble=preamble, snr_db=snr)])
        stim.wait_sectors()
        stim.add("IRQ 1")
        stim.check_status()
        stim.read(RB_FREQ, freq)
        stim.check_irq()
        stim.add("IRQ 0")
    stim.write(TR_FREQ, 0)
    stim.write(TR_PHASE, 0)
    set_bytes(stim, 4096)
    stim.note("full 4,096-byte sector")
    one_sector(stim, make_sector(rng, random_data(rng, 4096), preamble=128))


def test_back_to_back(stim, rng):
    stim.quiet_faults()
    set_bytes(stim, 120)
    parts = []
    for gap in (None, 7, 7, 8, 7):
        if gap is not None:
            parts.append(("low", gap))
        parts.append(make_sector(rng, random_data(rng, 120), preamble=64))
    results, sequence = stim.segment(parts)
    if sequence.late_events:
        raise cm.ModelError("back_to_back: a gap of 7 low clocks must meet the minimum gap")
    stim.wait_sectors()
    stim.check_status()
    stim.check_irq()


def test_late_start(stim, rng):
    stim.quiet_faults()
    set_bytes(stim, 100)
    stim.note("gate rises 4 clocks after the last beat, inside the gap")
    first = make_sector(rng, random_data(rng, 100), preamble=64)
    late = make_sector(rng, random_data(rng, 100), preamble=128)
    results, sequence = stim.segment([first, ("low", 3), late])
    if not results[-1].late or len(sequence.late_events) != 1:
        raise cm.ModelError("late_start: the model does not see a late start")
    stim.wait_sectors()
    stim.check_status()
    stim.check_irq()

    stim.note("gate rises in the last clock of the gap: one beat dropped")
    first = make_sector(rng, random_data(rng, 100), preamble=64)
    late = make_sector(rng, random_data(rng, 100), preamble=64)
    results, sequence = stim.segment([first, ("low", 6), late])
    if not results[-1].late or results[-1].first_beat - results[-2].last_beat != 8:
        raise cm.ModelError("late_start: the model does not start the sector at the gap end")
    stim.wait_sectors()
    stim.check_status()
    stim.check_irq()

    stim.note("gate high for 3 clocks inside the gap, then low: no sector")
    glitch = make_sector(rng, random_data(rng, 100), preamble=64)
    after = make_sector(rng, random_data(rng, 100), preamble=64)
    results, sequence = stim.segment(
        [glitch, ("low", 2), ("high", np.zeros((3, cm.LANES))), ("low", 20), after]
    )
    if sequence.late_no_sector != 1:
        raise cm.ModelError("late_start: the model does not see the lone gate")
    stim.wait_sectors()
    stim.check_status()
    stim.check_irq()


def test_sync_tolerance(stim, rng):
    stim.quiet_faults()
    set_bytes(stim, 80)
    for tol in (2, 0, 5, 7):
        if tol != 2:
            stim.write(SYNC_CTRL, (tol << 8) | 32)
            stim.commit()
        for errors, found in ((tol, True), (tol + 1, False)):
            stim.note(f"mark with {errors} errors, SYNC_TOL {tol}")
            sector = make_sector(rng, random_data(rng, 80), mark_errors=errors, check_data=found)
            results, _ = stim.segment([sector])
            want = sector.mark_end + EQ_DELAY
            if not found and results[0].frame.position == want:
                raise cm.ModelError("sync_tolerance: the model finds a mark beyond the tolerance")
            stim.wait_sectors()
            stim.check_status()
            stim.check_irq()


def test_sync_miss(stim, rng):
    stim.quiet_faults()
    set_bytes(stim, 80)
    stim.note("no mark written")
    sector = make_sector(rng, random_data(rng, 80), with_mark=False, check_data=False)
    results, _ = stim.segment([sector])
    if not results[0].frame.miss:
        raise cm.ModelError("sync_miss: the model finds a mark in random data")
    stim.wait_sectors()
    stim.check_status()
    stim.check_irq()

    stim.note("window closes before the mark ends")
    sector = make_sector(rng, random_data(rng, 80), preamble=96, check_data=False)
    stim.write(SYNC_WIN_LEN, sector.mark_end + EQ_DELAY - 1)
    stim.commit()
    results, _ = stim.segment([sector])
    if not results[0].frame.miss:
        raise cm.ModelError("sync_miss: the model finds the mark outside the window")
    stim.wait_sectors()
    stim.check_status()
    stim.check_irq()


def test_short_sector(stim, rng):
    stim.quiet_faults()
    set_bytes(stim, 200)
    stim.note("gate falls after 120 of 200 bytes, partial last beat")
    data = random_data(rng, 200)
    sector = make_sector(rng, data, preamble=64, cut_symbols=64 + 32 + 8 * 120, check_data=False)
    results, _ = stim.segment([sector])
    frame = results[0].frame
    if not frame.short or frame.delivered_bits % cm.LANES == 0:
        raise cm.ModelError("short_sector: expected a short sector with a partial beat")
    got = frame.nrz.reshape(-1)[: frame.delivered_bits]
    if not np.array_equal(got, ch.bytes_to_bits(data)[: frame.delivered_bits]):
        raise cm.ModelError("short_sector: model data differ from the written data")
    stim.wait_sectors()
    stim.check_status()
    stim.check_irq()

    stim.note("gate falls on the beat that ends the mark: short with no beat")
    sector = make_sector(rng, data, preamble=61, cut_symbols=61 + 32 + EQ_DELAY, check_data=False)
    results, _ = stim.segment([sector])
    frame = results[0].frame
    if not frame.short or len(frame.first) != 0:
        raise cm.ModelError("short_sector: expected a short sector with no beat")
    stim.wait_sectors()
    stim.check_status()
    stim.check_irq()


def full_scale_sector(stim, rng, expect_saturation):
    stim.quiet_faults()
    # Saturation and thermal asperity detection may fire here, so they are
    # kept away from erasures and loops and only the saturation kind is
    # checked.
    stim.write(FLT_MASK, 0x1E1F0000)
    stim.write(FLT_SAT, 0x1008)
    stim.commit()
    set_bytes(stim, 300)
    data = random_data(rng, 300)
    data[100:130] = 0xFF
    data[160:190] = 0x00
    start = 64 + 32
    overdrive = (start + 8 * 95, start + 8 * 195, 1.6)
    sector = make_sector(rng, data, preamble=64, overdrive=overdrive, check_data=False)
    full = (sector.codes == cm.ADC_MIN) | (sector.codes == cm.ADC_MAX)
    if full.all(axis=1).sum() < 40:
        raise cm.ModelError("full_scale: too few beats at full scale")
    results, _ = stim.segment([sector])
    if not results[0].frame.found or results[0].frame.short:
        raise cm.ModelError("full_scale: the model loses the sector framing")
    stim.wait_sectors()
    # No erase bit is set, so no beat is flagged, and FAULT, CNT_FAULT and
    # the FAULT interrupt stay clear whichever kinds fire.
    kind_bits = 0xF << 16
    if expect_saturation:
        status, frame = stim.last_status
        stim.last_status = (status | (1 << 16), frame)
        stim.check_status(fault_mask=kind_bits & ~(1 << 16))
    else:
        stim.check_status(fault_mask=kind_bits)
    stim.check_irq()
    stim.read(CNT_FAULT, 0)


def test_full_scale(stim, rng):
    full_scale_sector(stim, rng, expect_saturation=False)


def test_saturation_fault(stim, rng):
    full_scale_sector(stim, rng, expect_saturation=True)


def test_table_write_gate_high(stim, rng):
    stim.quiet_faults()
    set_bytes(stim, 240)
    old = dataclasses.replace(stim.active)
    new_pattern = 0x3A5C96E1
    new_coef3 = 96
    new_target = (32, 12, -4, 0)

    stim.note("shadow writes while the gate is high")
    sector = make_sector(rng, random_data(rng, 240))
    stim.segment([sector])
    stim.wait(60)
    stim.write(SYNC_PATTERN, new_pattern)
    stim.write(EQ_COEF0 + 12, new_coef3)
    stim.write(EQ_TARGET, cm.target_word(new_target))
    stim.read(SYNC_PATTERN, new_pattern)
    stim.read(EQ_COEF0 + 12, new_coef3)
    stim.read(EQ_TARGET, cm.target_word(new_target))
    stim.read(STATUS, 0x4, 0x5)  # in a sector, no commit pending
    stim.wait_sectors()
    stim.check_status()
    stim.check_irq()

    stim.note("next sector without COMMIT keeps the old settings")
    if stim.active != old:
        raise cm.ModelError("table_write_gate_high: active settings changed without COMMIT")
    one_sector(stim, make_sector(rng, random_data(rng, 240)))

    stim.note("after COMMIT the new pattern, coefficient and target apply")
    stim.commit()
    one_sector(stim, make_sector(rng, random_data(rng, 240), pattern=new_pattern))
    stim.note("the old pattern is now missed")
    sector = make_sector(rng, random_data(rng, 240), check_data=False)
    results, _ = stim.segment([sector])
    if not results[0].frame.miss:
        raise cm.ModelError("table_write_gate_high: the old pattern is still found")
    stim.wait_sectors()
    stim.check_status()
    stim.check_irq()


def test_fir_taps(stim, rng):
    stim.quiet_faults()
    set_bytes(stim, 200)
    stim.note("every FIR tap in use, both signs, at an SNR with bit errors")
    # Noiseless decisions hide an error of a few LSBs in the FIR, so these
    # sectors run where the model predicts some wrong decisions, and the mark
    # tolerance is opened so that they are still framed.
    stim.write(SYNC_CTRL, 0x720)
    shaped = (3, -5, 8, 102, -7, 4, -2, 1, -1, 2)
    for tap, value in enumerate(shaped):
        stim.write(EQ_COEF0 + 4 * tap, value & 0x3FF)
    stim.commit()
    for snr_db in (None, 11.0, 9.0):
        one_sector(stim, make_sector(rng, random_data(rng, 200), snr_db=snr_db, check_data=False))

    stim.note("coefficients at the ends of their range")
    extreme = (-512, 511, -512, 511, 0, 0, 0, 0, 511, -512)
    for tap, value in enumerate(extreme):
        stim.write(EQ_COEF0 + 4 * tap, value & 0x3FF)
    stim.commit()
    one_sector(stim, make_sector(rng, random_data(rng, 200), check_data=False))


def test_fe_gain_offset(stim, rng):
    stim.quiet_faults()
    set_bytes(stim, 200)
    stim.note("front-end gain above one, an offset, and clipping at the 8-bit output")
    stim.write(FE_GAIN, 0x1D3)
    stim.write(FE_OFFSET, (-7) & 0x3FF)
    stim.write(EQ_COEF0 + 12, 56)
    stim.commit()
    start = 64 + 32
    overdrive = (start + 8 * 40, start + 8 * 120, 1.6)
    stim.write(SYNC_CTRL, 0x720)
    stim.commit()
    for snr_db in (None, 24.0, 10.0):
        sector = make_sector(rng, random_data(rng, 200), overdrive=overdrive, snr_db=snr_db,
                             check_data=False)
        one_sector(stim, sector)

    stim.note("gain below one with a positive offset")
    stim.write(FE_GAIN, 0x0B7)
    stim.write(FE_OFFSET, 0x05B)
    stim.write(EQ_COEF0 + 12, 143)
    stim.commit()
    for snr_db in (30.0, 10.0):
        one_sector(stim, make_sector(rng, random_data(rng, 200), snr_db=snr_db, check_data=False))


def commit_at_drain(stim, rng):
    """A COMMIT written during a 150-byte sector, applied at its first drained clock."""
    stim.note("measure the first drained clock after a 150-byte sector")
    stim.segment([make_sector(rng, random_data(rng, 150))])
    stim.wait(40)
    stim.write(COMMIT, 1)
    stim.add("WQ", 0)
    stim.add("WDRAIN 2000", 400)
    stim.wait_sectors()
    stim.read(COMMIT, 0)
    stim.check_status()
    stim.check_irq()


def test_commit_with_gate_rise(stim, rng):
    stim.quiet_faults()
    set_bytes(stim, 150)
    new_pattern = 0x3A5C96E1
    old = dataclasses.replace(stim.active)

    commit_at_drain(stim, rng)

    stim.note("gate rises one clock before the first drained clock")
    stim.segment([make_sector(rng, random_data(rng, 150))])
    stim.wait(40)
    stim.write(SECTOR_BYTES, 90)
    stim.write(SYNC_PATTERN, new_pattern)
    stim.write(COMMIT, 1)
    stim.add("WQ", 0)
    stim.add("WOFF 1", 400)
    stim.segment([make_sector(rng, random_data(rng, 150))], emit_lead=False)
    stim.wait_sectors()
    stim.poll(COMMIT, 0, 1)
    stim.add("CHKAFTER")
    stim.active = dataclasses.replace(stim.shadow)
    stim.check_status()
    stim.check_irq()

    stim.note("COMMIT requested while a sector is in flight")
    stim.segment([make_sector(rng, random_data(rng, 90), pattern=new_pattern)])
    stim.wait(40)
    stim.write(SECTOR_BYTES, old.sector_bytes)
    stim.write(SYNC_PATTERN, old.sync_pattern)
    stim.write(COMMIT, 1)
    stim.read(COMMIT, 1)
    stim.read(STATUS, 0x1, 0x1)
    stim.add("WQ", 0)
    stim.add("WDRAIN 2000", 400)
    stim.active = dataclasses.replace(stim.shadow)
    stim.note("gate rises in the first drained clock")
    stim.segment([make_sector(rng, random_data(rng, 150))], emit_lead=False)
    stim.wait_sectors()
    stim.add("CHKCOMMIT")
    stim.read(COMMIT, 0)
    stim.check_status()
    stim.check_irq()


def reset_map(stim, fdts_image):
    for addr, value in cm.RESET_VALUES:
        stim.read(addr, value)
    for addr, value in fdts_image:
        stim.read(addr, value)


def test_reset_mid_sector(stim, rng, fdts_image):
    stim.quiet_faults()
    stim.write(TR_PHASE, 0x28)
    stim.write(IRQ_ENABLE, IRQ_ALL)
    set_bytes(stim, 400)
    stim.note("rst_n while the decoder stream is delivering")
    stim.segment([make_sector(rng, random_data(rng, 400))])
    stim.add("WV 2000", 400)
    stim.wait(20)
    stim.add("PW 28")
    stim.reset(3)
    stim.note("first cycle after the release")
    stim.read(ID, cm.reset_value("ID"))
    stim.note("every register at its reset value")
    reset_map(stim, fdts_image)
    stim.reset(2)
    stim.write(IRQ_ENABLE, 0x3)
    stim.read(IRQ_ENABLE, 0x3)
    stim.write(IRQ_ENABLE, 0)
    stim.note("the next sector after reset")
    stim.quiet_faults()
    set_bytes(stim, 200)
    one_sector(stim, make_sector(rng, random_data(rng, 200)))


def test_apb_first_cycle(stim, rng):
    stim.note("write then read in the first clock after the release")
    stim.write(CTRL, 0x5)
    stim.read(CTRL, 0x5)
    stim.reset(2)
    stim.read(CTRL, cm.reset_value("CTRL"))
    stim.reset(2)
    stim.write(SYNC_PATTERN, 0x12345678)
    stim.read(SYNC_PATTERN, 0x12345678)
    stim.read(COMMIT, 0)


UNMAPPED = [
    0x04C, 0x050, 0x05C, 0x070, 0x07C, 0x0A8, 0x0FC, 0x110, 0x13C, 0x178, 0x17C, 0x1BC,
    0x1C8, 0x1CC, 0x1EC, 0x1FC, 0x224, 0x27C, 0x3FC, 0x414, 0x418, 0x41C, 0x5F4, 0x5FC,
    0x640, 0x7FC, 0x800, 0x804, 0x814, 0x9D0, 0xC08, 0xFFC,
]


def test_pslverr(stim, rng, fdts_image):
    stim.note("unmapped addresses answer pslverr, read 0 and change nothing")
    for addr in UNMAPPED:
        stim.read_error(addr)
        stim.write(addr, 0xFFFFFFFF, 0xF, error=True)
        stim.read_error(addr)
    stim.note("mapped registers answer without pslverr and kept their values")
    reset_map(stim, fdts_image)
    stim.write(ID, 0)
    stim.read(ID, cm.reset_value("ID"))

    stim.note("byte strobes")
    stim.write(FE_GAIN, 0xABCD, 0x1)
    stim.read(FE_GAIN, 0x1CD)
    stim.write(FE_GAIN, 0x0300, 0x2)
    stim.read(FE_GAIN, 0x3CD)
    stim.write(FE_GAIN, 0x0000, 0x0)
    stim.read(FE_GAIN, 0x3CD)
    stim.write(SYNC_PATTERN, 0x11223344, 0xA)
    stim.read(SYNC_PATTERN, 0x11E13375)
    stim.write(EQ_TARGET, 0x00AA0000, 0x4)
    stim.read(EQ_TARGET, 0x00AA0D20)
    stim.write(COMMIT, 0x1, 0x2)
    stim.read(COMMIT, 0)


def test_stale_tag(stim, rng):
    stim.note("a buffer command with a tag that is neither held nor capturing")
    stim.write(BUF_CMD, 0x0501, 0x2)
    stim.read(BUF_ERR, 0)
    stim.read(CNT_CMD_ERR, 0)
    stim.write(BUF_CMD, 0x0501, 0x3)
    stim.read(BUF_ERR, 0x1)
    stim.read(CNT_CMD_ERR, 1)
    stim.read(IRQ_STATUS, 1 << 5, 1 << 5)
    stim.write(BUF_ERR, 0x1, 0x0)
    stim.read(BUF_ERR, 0x1)
    stim.write(BUF_ERR, 0x1, 0x1)
    stim.read(BUF_ERR, 0)
    stim.write(IRQ_STATUS, 1 << 5, 0x2)
    stim.read(IRQ_STATUS, 1 << 5, 1 << 5)
    stim.write(IRQ_STATUS, 1 << 5, 0x1)
    stim.read(IRQ_STATUS, 0, 1 << 5)


def test_fdts_clean(stim, rng):
    stim.quiet_faults()
    set_bytes(stim, 300)
    stim.note("tentative decisions of a clean sector against the written bits")
    stim.segment([make_sector(rng, random_data(rng, 300), preamble=64)], decisions=True)
    stim.add("WT 20000", 400)
    stim.wait_sectors()
    stim.check_status()
    stim.check_irq()


def test_tags(stim, rng):
    # Auto-lock would hold the missed sector in the replay buffer, and the
    # tag counter skips a locked tag, so it is turned off for a plain count.
    stim.write(FLT_AUTOLOCK, 0)
    stim.quiet_faults()
    set_bytes(stim, 40)
    stim.read(STATUS, 0x0002, 0xFF02)
    for index in range(4):
        stim.note(f"sector {index}")
        miss = index == 2
        sector = make_sector(rng, random_data(rng, 40), with_mark=not miss, check_data=not miss)
        stim.segment([sector])
        stim.wait_sectors()
        stim.check_status()
        stim.check_irq()
    stim.note("three sectors at the minimum gap")
    parts = [make_sector(rng, random_data(rng, 40))]
    for _ in range(2):
        parts += [("low", 7), make_sector(rng, random_data(rng, 40))]
    stim.segment(parts)
    stim.wait_sectors()
    stim.check_status()
    stim.check_irq()

    stim.note("the tag counter wraps from 255 to 0")
    set_bytes(stim, 8)
    parts = [make_sector(rng, random_data(rng, 8), preamble=32)]
    for _ in range(TAG_WRAP_SECTORS - 1):
        parts += [("low", 7), make_sector(rng, random_data(rng, 8), preamble=32)]
    results, _ = stim.segment(parts)
    tags = [result.tag for result in results]
    if 255 not in tags or tags[tags.index(255) + 1] != 0:
        raise cm.ModelError("tags: the run does not wrap the tag counter")
    stim.wait_sectors()
    stim.check_status()
    stim.check_irq()


# With the lock threshold at its top value every detector error counts
# towards lock, so a sector locks with its 16th used error and stays locked.
# The first error is taken from beat 20 of a sector at the earliest, so a
# sector of 32 beats never locks.
LOCK_GAP_BURST = 32 * cm.LANES  # preamble symbols, no mark
LOCK_GAP_BYTES = 256
LOCK_GAP_TR_LOCK = 0x0010FFFF


def test_lock_status_gap(stim, rng):
    # Auto-lock would keep the missed sectors in the replay buffer.
    stim.write(FLT_AUTOLOCK, 0)
    stim.write(cm.TR_LOCK, LOCK_GAP_TR_LOCK)
    delay = gen_loops.program_loops(globals(), stim, data_bytes=LOCK_GAP_BYTES)
    flags = SECT_SYNC_FOUND | SECT_SYNC_MISS
    status_mask = 0xFF | flags | SECT_SHORT | SECT_LOCKED | cm.SECT_REPLAY | cm.SECT_ABORT
    # A one-beat sector posts its status a few clocks after the sector
    # before it, too soon for an APB read in between, so only its own status
    # is read.
    for order in (("burst", "locking"), ("locking", "burst"), ("locking", "beat")):
        pair = []
        statuses = []
        for index, kind in enumerate(order):
            tag = (stim.next_tag + index) % cm.TAG_MOD
            seed = int(rng.integers(1, 1 << 30))
            if kind == "locking":
                channel = gen_loops.Channel(phase=-0.375, ppm=150.0, seed=seed)
                pair.append(gen_loops.loop_sector(rng, kind, random_data(rng, LOCK_GAP_BYTES),
                                                  channel, check_lock=True))
                statuses.append(tag | SECT_SYNC_FOUND | SECT_LOCKED)
            else:
                symbols = LOCK_GAP_BURST if kind == "burst" else cm.LANES
                bits = np.resize(np.array(ch.PREAMBLE_UNIT, dtype=np.uint8), symbols)
                pair.append(gen_loops.LoopSector(kind, np.zeros(0, dtype=np.uint8), bits, -1,
                                                 symbols, gen_loops.Channel(phase=0.25, seed=seed)))
                statuses.append(tag | SECT_SYNC_MISS)
                stim.counts["miss"] += 1
                stim.irq |= IRQ_SYNC_MISS
        stim.note(f"{order[0]} sector then {order[1]} sector at the minimum gap")
        gen_loops.play(stim, pair, delay, gap=7)

        if order[1] != "beat":
            stim.note("status of the first sector while the second is in flight")
            stim.poll(SECT_STATUS, statuses[0], 0xFF | flags, 4000)
            stim.read(SECT_STATUS, statuses[0], status_mask)
        gen_loops.wait_loop_sectors(stim)
        stim.read(SECT_STATUS, statuses[1], status_mask)
        stim.read(CNT_SECTORS, stim.counts["sectors"])
        stim.read(CNT_SYNC_MISS, stim.counts["miss"])
        stim.read(CNT_FAULT, 0)
        stim.check_irq()


# Writable bits of the remaining settings
SETTINGS_BITS = (
    ("TR_GAIN_ACQ", 0x1F1F),
    ("TR_GAIN_TRK", 0x1F1F),
    ("TR_SWITCH", 0x7FF),
    ("ADAPT_START", 0x7FF),
    ("VIT_MASK", 0xFFFF),
    ("VIT_CTRL", 0x7),
    ("SYNC_WIN_START", 0xFFFF),
    ("ERASE_GUARD", 0xF),
    ("CAPT_TAIL", 0x1F),
    ("ALT_FE_AGC", 0x11F),
    ("ALT_FE_BLW", 0x11F),
    ("ALT_EQ_LMS", 0x3F),
    ("ALT_EQ_ADAPT_MASK", 0x3FF),
    ("ALT_ERASE_GUARD", 0xF),
    ("FLT_SPAN_MERGE", 0xFF),
)


def merge_bytes(old, value, strb):
    lanes = sum(0xFF << (8 * lane) for lane in range(4) if strb >> lane & 1)
    return (old & ~lanes) | (value & lanes)


def test_regmap_settings(stim, rng):
    stim.quiet_faults()

    stim.note("reset values, writable bits and byte strobes")
    for name, bits in SETTINGS_BITS:
        addr = cm.OFFSETS[name]
        reset = cm.reset_value(name)
        stim.read(addr, reset)
        stim.write(addr, ALL)
        stim.read(addr, bits)
        stim.write(addr, 0)
        stim.read(addr, 0)
        held = 0
        for strb, value in ((0x1, 0xA5A5A5A5), (0x2, 0x5A5A5A5A), (0x4, ALL), (0x8, ALL),
                            (0x5, 0x3C3C3C3C), (0xA, 0xC3C3C3C3), (0x0, ALL)):
            stim.write(addr, value, strb)
            held = merge_bytes(held, value, strb) & bits
            stim.read(addr, held)
        stim.write(addr, reset)
        stim.read(addr, reset)

    stim.note("shadow values read back before and after COMMIT")
    values = {name: int(rng.integers(0, 1 << 32)) & bits for name, bits in SETTINGS_BITS}
    for name, value in values.items():
        stim.write(cm.OFFSETS[name], value)
    stim.read(COMMIT, 0)
    for name, value in values.items():
        stim.read(cm.OFFSETS[name], value)
    stim.write(COMMIT, 1)
    stim.poll(COMMIT, 0, 1)
    for name, value in values.items():
        stim.read(cm.OFFSETS[name], value)
    for name, _ in SETTINGS_BITS:
        stim.write(cm.OFFSETS[name], cm.reset_value(name))
    stim.commit()

    stim.note("a window start written during a sector acts only after COMMIT")
    set_bytes(stim, 80)
    data = random_data(rng, 80)
    sector = make_sector(rng, data)
    stim.segment([sector])
    stim.wait(40)
    late_start = sector.mark_end + EQ_DELAY + 8
    stim.write(SYNC_WIN_START, late_start)
    stim.write(COMMIT, 1)
    stim.read(COMMIT, 1)
    stim.read(SYNC_WIN_START, late_start)
    stim.wait_sectors()
    stim.poll(COMMIT, 0, 1)
    stim.check_status()
    stim.check_irq()
    stim.active = dataclasses.replace(stim.shadow)
    results, _ = stim.segment([make_sector(rng, data, check_data=False)])
    if not results[0].frame.miss:
        raise cm.ModelError("regmap_settings: the model finds the mark before the window")
    stim.wait_sectors()
    stim.check_status()
    stim.check_irq()

    stim.note("detector settings through a noisy sector")
    stim.write(SYNC_WIN_START, cm.reset_value("SYNC_WIN_START"))
    stim.write(VIT_CTRL, 0x2)
    stim.write(ERASE_GUARD, 0x5)
    stim.commit()
    one_sector(stim, make_sector(rng, random_data(rng, 80), snr_db=10.0, check_data=False))
    stim.write(VIT_MASK, 0x7BDE)
    stim.commit()
    one_sector(stim, make_sector(rng, random_data(rng, 80), snr_db=12.0, check_data=False))


def test_one_byte_sector(stim, rng):
    stim.quiet_faults()
    set_bytes(stim, 1)
    stim.note("a one-byte sector is a single decoder beat")
    for snr_db in (None, 20.0):
        one_sector(stim, make_sector(rng, random_data(rng, 1), snr_db=snr_db))
    stim.note("two in a row")
    stim.segment([make_sector(rng, random_data(rng, 1)), ("low", 12), make_sector(rng, random_data(rng, 1))])
    stim.wait_sectors()
    stim.check_status()
    stim.check_irq()

    stim.note("a read gate of one beat is a sector of one beat with no mark")
    results, _ = stim.segment([("high", make_sector(rng, random_data(rng, 1)).codes[:1])])
    if len(results) != 1 or not results[0].frame.miss:
        raise cm.ModelError("one_byte_sector: the model does not miss the mark of a one-beat gate")
    stim.wait_sectors()
    stim.check_status()
    stim.check_irq()


def test_commit_on_drain(stim, rng):
    stim.quiet_faults()
    set_bytes(stim, 150)
    commit_at_drain(stim, rng)

    # The second COMMIT is moved across the clock of the copy, so one of
    # the writes falls into it.
    for offset, count in ((3, 120), (2, 150), (1, 120), (0, 150)):
        stim.note(f"a second COMMIT {offset} clocks before the first drained clock")
        stim.segment([make_sector(rng, random_data(rng, 150))])
        stim.wait(40)
        stim.write(SECTOR_BYTES, count)
        stim.write(COMMIT, 1)
        stim.read(COMMIT, 1)
        stim.add("WQ", 0)
        stim.add(f"WOFF {offset:x}", 400)
        stim.write(COMMIT, 1)
        stim.wait_sectors()
        stim.read(COMMIT, 0)
        stim.read(SECTOR_BYTES, count)
        stim.check_status()
        stim.check_irq()
        stim.active = dataclasses.replace(stim.shadow)
        stim.note("the next sector has the committed length")
        one_sector(stim, make_sector(rng, random_data(rng, 150), check_data=False))
        stim.write(SECTOR_BYTES, 150)
        stim.commit()


def test_commit_during_replay(stim, rng):
    retry = gen_retry
    retry.setup(stim, 300)
    stim.note("COMMIT written while a replay pass runs")
    first = retry.sector(stim, rng, 300)
    [(captured, codes)] = retry.live(stim, first)
    stim.wait_sectors()
    retry.check_all(stim)
    retry.buffer_is(stim, retry.HELD, captured.tag)
    retry.replay_pass(stim, codes, captured.tag, first.data)
    retry.command(stim, retry.REPLAY, captured.tag)
    stim.add("WRPL 4000", 200)
    stim.write(SECTOR_BYTES, 200)
    stim.write(ALT_FE_GAIN, 0x0E0)
    stim.write(COMMIT, 1)
    pending = 0x1 | retry.STATUS_REPLAYING
    stim.read(STATUS, pending, pending)
    stim.wait(100)
    stim.read(STATUS, pending, pending)
    retry.wait_replays(stim)
    stim.poll(COMMIT, 0, 1)
    stim.active = dataclasses.replace(stim.shadow)
    retry.buffer_is(stim, retry.LOCKED, captured.tag)
    retry.check_all(stim)

    stim.note("the next pass and the next live sector use the committed values")
    retry.replay_pass(stim, codes, captured.tag, first.data[:200])
    retry.command(stim, retry.REPLAY, captured.tag)
    retry.wait_replays(stim)
    retry.check_all(stim)
    retry.command(stim, retry.RELEASE, captured.tag)
    second = retry.sector(stim, rng, 300)
    [(result, _)] = retry.live(stim, second)
    retry.check_frame(result.frame, second.data[:200], "live sector")
    stim.wait_sectors()
    retry.check_all(stim)


def test_replay_abort_early(stim, rng):
    retry = gen_retry
    retry.setup(stim, 300)
    stim.note("a replay pre-empted before the framing stage gives its first beat")
    first = retry.sector(stim, rng, 300, preamble=800)
    [(captured, codes)] = retry.live(stim, first)
    stim.wait_sectors()
    retry.check_all(stim)
    retry.command(stim, retry.REPLAY, captured.tag)
    stim.poll(STATUS, retry.STATUS_REPLAYING, retry.STATUS_REPLAYING, 400)
    stim.wait(40)
    stim.read(SECT_STATUS, stim.last_status[0], ALL & ~SECT_LOCKED)
    retry.live_late(stim, retry.sector(stim, rng, 300, preamble=128), 6, emit_lead=False)

    # The cut pass posts a status of its own with ABORT set and no sync miss.
    stim.counts["sectors"] += 1
    abort_mask = 0xFF | cm.SECT_REPLAY | cm.SECT_ABORT | SECT_SYNC_MISS | SECT_SYNC_FOUND
    stim.poll(SECT_STATUS, captured.tag | cm.SECT_REPLAY | cm.SECT_ABORT, abort_mask, 400)
    retry.buffer_is(stim, retry.LOCKED, captured.tag, pending=True)
    stim.wait_sectors()

    stim.note("the rerun delivers the whole sector once")
    retry.replay_pass(stim, codes, captured.tag, first.data)
    retry.wait_replays(stim)
    retry.buffer_is(stim, retry.LOCKED, captured.tag)
    retry.check_all(stim, position=False)


def preamble_step(codes):
    samples = np.asarray(codes[2:4], dtype=float).reshape(-1)
    n = np.arange(len(samples))
    i_sum = np.sum(samples * np.cos(np.pi * n / 2))
    q_sum = -np.sum(samples * np.sin(np.pi * n / 2))
    # The angle is a fraction of the 4 UI preamble period.
    phase = (4 * np.arctan2(q_sum, i_sum) / (2 * np.pi)) % 1.0
    return int(np.floor(phase * 128 + 0.5)) % 128, float(np.hypot(i_sum, q_sum))


def test_zps_half_turn_down(stim, rng):
    stim.quiet_faults()
    set_bytes(stim, 100)
    sector = make_sector(rng, random_data(rng, 100))
    step, magnitude = preamble_step(sector.codes)
    if magnitude < 32:
        raise cm.ModelError("zps_half_turn_down: preamble vector too small for the angle bound")

    # The loop is open with F at -2 steps per clock, so the target keeps
    # falling while the word slews, and a move of -57 steps then takes four
    # full steps down. The reference run moves by about 0 from 57 steps
    # lower. Both measure the same samples, so their moves differ by exactly
    # the 57 steps of their targets whatever step the angle rounds to.
    move = -57
    freq = -2 << 16
    start = 0x30
    decoy = 0x10
    runs = (
        ("a move of -57 steps with four full slew steps down", start, (step + move) % 128, "RS"),
        ("reference run with no move from 57 steps lower", (start + move) % 128, step, "RSAME"),
    )
    for text, phase, target, check in runs:
        # A sector with ZPS_EN clear and F at 0 leaves A at its TR_PHASE
        # with zero fraction, which is where the zero-phase-start sector
        # then starts from.
        stim.note(f"{text}: start at 0x{phase:02x}")
        stim.write(TR_CTRL, 0)
        stim.write(TR_FREQ, 0)
        stim.write(TR_PHASE, phase)
        stim.commit()
        one_sector(stim, sector)
        stim.read(RB_PHASE, phase << 16)

        # TR_PHASE is the same decoy in both runs. A start that loaded it
        # would end the runs 57 steps apart.
        stim.note(text)
        stim.write(TR_CTRL, TR_ZPS_EN)
        stim.write(TR_FREQ, freq & 0xFFFFF)
        stim.write(TR_PHASE, decoy)
        stim.write(TR_ZPS_TARGET, target)
        stim.commit()
        stim.segment([sector])

        # F starts with the commit above and stops with a commit taken on
        # the first drained clock after the sector. The stimulus and the
        # sector are the same in both runs, so F runs for the same clocks.
        stim.wait(40)
        stim.write(TR_FREQ, 0)
        stim.write(COMMIT, 1)
        stim.read(COMMIT, 1)
        stim.wait_sectors()
        stim.poll(COMMIT, 0, 1)
        stim.check_status()
        stim.check_irq()
        stim.read(RB_FREQ, 0)
        stim.read(RB_PHASE, 0, 0xFFFF)
        stim.add(f"{check} {RB_PHASE:03x}")


def test_late_seed(stim, rng):
    retry = gen_retry
    beats = 193
    limit = 33554
    retry.setup(stim, 100)
    stim.write(cm.ALT_TR_MODE, cm.TR_MODE_RETIMED)
    stim.write(cm.ALT_TR_GAIN_ACQ, 0x1F10)
    stim.write(TR_CTRL, TR_LOOP_EN)
    stim.write(TR_GAIN_ACQ, 0x1F10)
    stim.write(TR_SWITCH, 0x7FF)
    stim.write(cm.FLT_AUTOLOCK, 0)

    # Every beat carries the same 2T preamble, and the target sits a quarter
    # UI above its phase, so every acquisition error is positive and an
    # integral shift of 31 adds nothing to F. The loop then stays pinned
    # where TR_FREQ puts it, and no tracking error arms the lock rule.
    codes = np.tile(np.array([14, 30, -14, -30, 14, 30, -14, -30], dtype=np.int64), (beats, 1))
    samples = codes[0].astype(float)
    n = np.arange(cm.LANES)
    theta = np.arctan2(-np.sum(samples * np.sin(np.pi * n / 2)), np.sum(samples * np.cos(np.pi * n / 2)))
    theta = int(round((4 * theta / (2 * np.pi)) % 1.0 * 1024))
    stim.write(TR_ZPS_TARGET, ((theta + 256) // 8) % 128)
    preamble = Sector(np.zeros(0, dtype=np.uint8), np.zeros(0, dtype=np.uint8), codes, -1, False)

    # With F pinned at the limit the seed is offered in the clock after the
    # last beat (192) is at the front-end output, after the capture ended.
    # A retimed pass starts F from it. Without a seed it starts from 0.
    cases = (
        ("F pinned at +33,554: a late seed take", limit, (limit - 1024, limit)),
        ("F at 0: no seed", 0, (-1024, 0)),
    )
    for text, freq, (low, high) in cases:
        stim.note(text)
        stim.write(TR_FREQ, freq)
        stim.commit()
        [(captured, captured_codes)] = retry.live(stim, preamble)
        if not captured.frame.miss:
            raise cm.ModelError("late_seed: the model finds a mark in the preamble")
        stim.wait_sectors()
        retry.check_all(stim)
        stim.add(f"RRANGES {RB_FREQ:03x} {freq:x} {freq:x} fffff")
        retry.buffer_is(stim, retry.HELD, captured.tag)
        retry.replay_pass(stim, captured_codes, captured.tag)
        status, frame = stim.last_status
        stim.last_status = (status | cm.SECT_RETIMED, frame)
        retry.command(stim, retry.REPLAY, captured.tag)
        retry.wait_replays(stim)
        stim.add(f"RRANGES {RB_FREQ:03x} {low & 0xFFFFF:x} {high & 0xFFFFF:x} fffff")
        retry.buffer_is(stim, retry.LOCKED, captured.tag)
        retry.command(stim, retry.RELEASE, captured.tag)
        retry.check_all(stim)


TESTS = {
    "random_sectors": test_random_sectors,
    "back_to_back": test_back_to_back,
    "late_start": test_late_start,
    "sync_tolerance": test_sync_tolerance,
    "sync_miss": test_sync_miss,
    "short_sector": test_short_sector,
    "full_scale": test_full_scale,
    "table_write_gate_high": test_table_write_gate_high,
    "commit_with_gate_rise": test_commit_with_gate_rise,
    "fir_taps": test_fir_taps,
    "fe_gain_offset": test_fe_gain_offset,
    "reset_mid_sector": test_reset_mid_sector,
    "apb_first_cycle": test_apb_first_cycle,
    "pslverr": test_pslverr,
    "stale_tag": test_stale_tag,
    "saturation_fault": test_saturation_fault,
    "fdts_clean": test_fdts_clean,
    "tags": test_tags,
    "lock_status_gap": test_lock_status_gap,
    "regmap_settings": test_regmap_settings,
    "one_byte_sector": test_one_byte_sector,
    "commit_on_drain": test_commit_on_drain,
    "commit_during_replay": test_commit_during_replay,
    "replay_abort_early": test_replay_abort_early,
    "zps_half_turn_down": test_zps_half_turn_down,
    "late_seed": test_late_seed,
}
NEEDS_FDTS_IMAGE = ("reset_mid_sector", "pslverr")
import gen_retry  # noqa: E402
gen_retry.register(globals())

import gen_loops  # noqa: E402

gen_loops.register(globals())

import gen_adapt  # noqa: E402

gen_adapt.register(globals())

import gen_mutants  # noqa: E402

gen_mutants.register(globals())

import gen_spans_rtl  # noqa: E402

gen_spans_rtl.register(globals())

import gen_spans  # noqa: E402

gen_spans.register(globals())

import gen_lock  # noqa: E402

gen_lock.register(globals())

import gen_slip  # noqa: E402

gen_slip.register(globals())

import gen_tail  # noqa: E402

gen_tail.register(globals())

import gen_fest  # noqa: E402

gen_fest.register(globals())

import gen_trv  # noqa: E402

gen_trv.register(globals())

import gen_fltcfg  # noqa: E402

gen_fltcfg.register(globals())

import gen_gate  # noqa: E402

gen_gate.register(globals())

import gen_slipdecl  # noqa: E402

gen_slipdecl.register(globals())

import gen_coast  # noqa: E402

gen_coast.register(globals())

import gen_races  # noqa: E402

gen_races.register(globals())

import gen_turnover  # noqa: E402

gen_turnover.register(globals())

import gen_recover  # noqa: E402

gen_recover.register(globals())

import gen_cmdclock  # noqa: E402

gen_cmdclock.register(globals())

import gen_trfreeze  # noqa: E402

gen_trfreeze.register(globals())

import gen_tailsweep  # noqa: E402

gen_tailsweep.register(globals())

import gen_slipsweep  # noqa: E402

gen_slipsweep.register(globals())

import gen_trpreamble  # noqa: E402

gen_trpreamble.register(globals())

import gen_trspan  # noqa: E402

gen_trspan.register(globals())

import gen_sliptail  # noqa: E402

gen_sliptail.register(globals())

import gen_aspspread  # noqa: E402

gen_aspspread.register(globals())

import gen_trownfreeze  # noqa: E402

gen_trownfreeze.register(globals())

import gen_slippeak  # noqa: E402

gen_slippeak.register(globals())

import gen_trownvariants  # noqa: E402

gen_trownvariants.register(globals())

import gen_freezeend  # noqa: E402

gen_freezeend.register(globals())

import gen_asplock  # noqa: E402

gen_asplock.register(globals())

import gen_peakfreeze  # noqa: E402

gen_peakfreeze.register(globals())


def fdts_reset_image():
    import fdts_tables

    table = fdts_tables.derive(cm.Settings().target)
    return [(addr, value) for addr, value in fdts_tables.register_image(table, with_target=False)]


def write_test(out, name, image):
    rng = np.random.default_rng([SEED] + list(name.encode()))
    stim = Stim(name)
    if name in NEEDS_FDTS_IMAGE:
        TESTS[name](stim, rng, image)
    else:
        TESTS[name](stim, rng)
    with open(os.path.join(out, f"{name}.stim"), "w") as handle:
        handle.write(stim.text())
    return f"{name}: {len(stim.lines)} commands, about {stim.clocks} clocks"


def main():
    parser = argparse.ArgumentParser(description="stimulus and expected files of the top-level tests")
    parser.add_argument("--out", required=True)
    parser.add_argument("--test", action="append")
    parser.add_argument("--jobs", type=int, default=1)
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)
    names = args.test or list(TESTS)
    image = fdts_reset_image() if any(n in NEEDS_FDTS_IMAGE for n in names) else None

    # Each test draws from its own generator, seeded by its name, so the
    # files do not depend on the order or the number of jobs.
    if args.jobs <= 1 or len(names) == 1:
        for name in names:
            print(write_test(args.out, name, image))
        return
    context = multiprocessing.get_context("fork")
    with context.Pool(args.jobs) as pool:
        runs = [pool.apply_async(write_test, (args.out, name, image)) for name in names]
        for run in runs:
            print(run.get(), flush=True)


if __name__ == "__main__":
    main()
