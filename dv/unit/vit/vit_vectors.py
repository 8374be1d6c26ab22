import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))

import channel  # noqa: E402
import crb_model as model  # noqa: E402

CHECK_DATA = 1
CHECK_SB = 2
GAP_IDLE = model.MIN_GAP - 1  # idle beats between two sectors at the minimum gap
BASE = (32, 13, -3, 0)
EPR4 = (24, 24, -24, -24)
RLL_121 = (16, 32, 16, 0)


# TRAFFIC
class Traffic:
    """Beats of one settings period: sector samples, sideband and idle gaps."""

    def __init__(self, rng):
        self.rng = rng
        self.data = []
        self.sb = []
        self.tag = 0
        self.declared = set()  # input clocks with a loss-of-lock declaration

    def clocks(self):
        return sum(len(part) for part in self.sb)

    def declare(self, offset=0):
        """A declaration arrives with the clock offset after the last one so far."""
        self.declared.add(self.clocks() - 1 + offset)

    def idle(self, count):
        self.data.append(self.rng.integers(-128, 128, size=(count, 8)))
        self.sb.append(np.zeros(count, dtype=np.int64))

    def sector(self, samples, replay=False, fault_rate=0.0, faults=None, late=None, open_end=False):
        samples = np.asarray(samples, dtype=np.int64).reshape(-1, 8)
        beats = len(samples)
        if faults is None:
            faults = self.rng.random(beats) < fault_rate
        if late is None:
            late = bool(self.rng.integers(0, 2))
        sos = np.arange(beats) == 0
        eos = (np.arange(beats) == beats - 1) & (not open_end)
        self.data.append(samples)
        self.sb.append(model.sb_pack(1, sos, eos, int(replay), np.asarray(faults, dtype=np.int64), self.tag, int(late)))
        self.tag = (self.tag + 1) % 256

    def arrays(self):
        if not self.data:
            return np.zeros((0, 8), dtype=np.int64), np.zeros(0, dtype=np.int64), np.zeros(0, dtype=np.int64)
        sb = np.concatenate(self.sb).astype(np.int64)
        lol = np.zeros(len(sb), dtype=np.int64)
        for clock in self.declared:
            if not 0 <= clock < len(sb):
                raise model.ModelError("declaration outside the traffic")
            lol[clock] = 1
        return np.concatenate(self.data).astype(np.int64), sb, lol


def noisy_samples(rng, beats, target, snr_db, bits=None):
    if bits is None:
        bits = channel.random_bits(rng, 8 * beats)
    _, quantized = channel.equalized_samples(bits, target, snr_db, rng)
    return quantized


# CASE FILES
def expected_block(data, sb, lol, settings, cut=False):
    """Expected lines of a traffic block; a cut block may end inside a sector."""
    check = np.full(len(sb), CHECK_SB, dtype=np.int64)
    defined = len(sb)
    if cut:
        valid = model.sb_bit(sb, model.SB_VALID).astype(bool)
        starts = np.flatnonzero(valid & model.sb_bit(sb, model.SB_SOS).astype(bool))
        ends = np.flatnonzero(valid & model.sb_bit(sb, model.SB_EOS).astype(bool))
        if len(starts) and (not len(ends) or ends[-1] < starts[-1]):
            defined = int(starts[-1])
    bits = np.zeros((len(sb), 8), dtype=np.uint8)
    erase = np.zeros((len(sb), 8), dtype=np.uint8)
    if defined:
        b, e, _ = model.vit_stream(data[:defined], sb[:defined], settings, lol[:defined])
        bits[:defined] = b
        erase[:defined] = e
        check[:defined] |= CHECK_DATA * model.sb_bit(sb[:defined], model.SB_VALID)
    return bits, erase, check


def pack_lanes(values):
    values = np.asarray(values, dtype=np.int64) & 0xFF
    return (values.astype(np.uint64) << (8 * np.arange(values.shape[1], dtype=np.uint64))).sum(
        axis=1, dtype=np.uint64
    )


def pack_bits(values):
    return (np.asarray(values, dtype=np.int64) << np.arange(values.shape[1])).sum(axis=1)


def write_case(prefix, items):
    """Write prefix.vec and prefix.exp from a list of items.

    Items are ("S", Settings), ("T", Traffic) for traffic under the current
    settings, ("C", Traffic) for traffic that a reset cuts, and ("R", clocks).
    Returns the number of beats whose data is checked.
    """
    settings = model.Settings()
    checked = 0
    with open(prefix + ".vec", "w") as vec, open(prefix + ".exp", "w") as exp:
        for kind, value in items:
            if kind == "S":
                settings = value
                vec.write(
                    "S %08x %04x %x %x %x\n"
                    % (
                        model.target_word(settings.target),
                        settings.vit_mask & 0xFFFF,
                        settings.vit_bm_shift & 7,
                        settings.erase_guard & 0xF,
                        settings.alt_erase_guard & 0xF,
                    )
                )
            elif kind == "R":
                vec.write("R %d\n" % value)
            else:
                data, sb, lol = value.arrays()
                bits, erase, check = expected_block(data, sb, lol, settings, cut=kind == "C")
                words = pack_lanes(data).tolist()
                sides = sb.tolist()
                vec.write("".join("B %016x %04x %x\n" % row for row in zip(words, sides, lol.tolist())))
                rows = zip(pack_bits(bits).tolist(), pack_bits(erase).tolist(), sides, check.tolist())
                exp.write("".join("%02x %02x %04x %d\n" % row for row in rows))
                checked += int((check & CHECK_DATA).astype(bool).sum())
    return checked


# CASES
def case_random_sectors(rng):
    settings = model.Settings()
    traffic = Traffic(rng)
    traffic.idle(3)
    lengths = [1, 2, 3, 7, 8, 9, 12, 13, 15, 16, 17, 24, 25, 31, 33, 64, 129]
    lengths += [int(v) for v in rng.integers(1, 200, size=23)]
    rng.shuffle(lengths)
    for beats in lengths:
        snr = None if rng.random() < 0.3 else float(rng.uniform(8.0, 20.0))
        traffic.sector(
            noisy_samples(rng, beats, settings.target, snr),
            replay=rng.random() < 0.25,
            fault_rate=0.05,
        )
        traffic.idle(GAP_IDLE + int(rng.choice([0, 0, 1, 3, 20, 70])))
    return [("S", settings), ("T", traffic)]


def case_min_gap(rng):
    settings = model.Settings(erase_guard=1, alt_erase_guard=3)
    traffic = Traffic(rng)
    traffic.idle(1)
    lengths = [1] * 12 + [2, 1, 9, 1, 8, 16, 1, 4, 3, 40, 1, 1, 13, 100, 1, 64, 65, 7]
    for beats in lengths:
        traffic.sector(
            noisy_samples(rng, beats, settings.target, 14.0),
            replay=rng.random() < 0.3,
            fault_rate=0.1,
        )
        traffic.idle(GAP_IDLE)
    return [("S", settings), ("T", traffic)]


def case_erasure_guard(rng):
    items = []
    for guard, alt in ((0, 15), (1, 0), (15, 1), (2, 2)):
        settings = model.Settings(erase_guard=guard, alt_erase_guard=alt)
        traffic = Traffic(rng)
        for replay in (False, True):
            for beats, faults in (
                (1, [1]),
                (1, [0]),
                (6, [1, 0, 0, 0, 0, 0]),
                (6, [0, 0, 0, 0, 0, 1]),
                (40, None),
                (20, [0] * 9 + [1] + [0] * 10),
                (3, [0, 1, 0]),
            ):
                flags = None if faults is None else np.array(faults, dtype=bool)
                traffic.sector(
                    noisy_samples(rng, beats, settings.target, 16.0),
                    replay=replay,
                    faults=flags,
                    fault_rate=0.08,
                )
                traffic.idle(GAP_IDLE)
        items += [("S", settings), ("T", traffic)]
    return items


def case_code_constrained(rng):
    settings = model.Settings(target=RLL_121, vit_mask=model.runlength_mask(), vit_bm_shift=4)
    traffic = Traffic(rng)
    for beats, snr in ((1, None), (5, None), (64, None), (130, None), (90, 16.0), (200, 13.0), (33, 18.0)):
        bits = channel.runlength_bits(rng, 8 * beats)
        traffic.sector(noisy_samples(rng, beats, RLL_121, snr, bits), fault_rate=0.05)
        traffic.idle(GAP_IDLE + 2)
    # random data through the constrained trellis
    for beats in (17, 48):
        traffic.sector(noisy_samples(rng, beats, RLL_121, 12.0))
        traffic.idle(GAP_IDLE)
    # code-violating paths: +-+ or -+- at the sector end, where the best
    # final state has only removed branches behind it, and mid-sector
    for beats, where in ((1, -3), (2, -3), (9, -3), (9, -4), (12, 40), (12, 63)):
        bits = channel.runlength_bits(rng, 8 * beats)
        value = int(rng.integers(0, 2))
        at = where % (8 * beats)
        bits[at : at + 3] = [value, 1 - value, value]
        traffic.sector(noisy_samples(rng, beats, RLL_121, None, bits))
        traffic.idle(GAP_IDLE)
    return [("S", settings), ("T", traffic)]


def accepted(samples, settings):
    try:
        model.viterbi_sectors([np.asarray(samples).reshape(-1)], settings.target, settings.vit_mask, settings.vit_bm_shift)
    except model.ModelError:
        return False
    return True


def case_extremes(rng):
    items = []
    plans = [
        (BASE, 0xFFFF, 0),
        (BASE, 0xFFFF, 7),
        (EPR4, 0xFFFF, 0),
        ((127, 0, 0, 0), 0xFFFF, 3),
        ((-40, 40, -30, 17), 0xFFFF, 2),
        ((32, 13, -3, 0), 0xFFFF & ~(1 << 5) & ~(1 << 10), 4),
        ((0, 0, 0, 0), 0xFFFE, 4),
        ((0, 0, 0, 0), 0xFFFF, 1),
    ]
    for target, mask, shift in plans:
        settings = model.Settings(target=target, vit_mask=mask, vit_bm_shift=shift)
        traffic = Traffic(rng)
        for beats in (1, 8, 23, 70):
            for kind in ("rails", "uniform", "zero"):
                if kind == "rails":
                    samples = rng.choice([-128, 127], size=8 * beats)
                elif kind == "uniform":
                    samples = rng.integers(-128, 128, size=8 * beats)
                else:
                    samples = np.zeros(8 * beats, dtype=np.int64)
                if not accepted(samples, settings):
                    continue
                traffic.sector(samples, fault_rate=0.1)
                traffic.idle(GAP_IDLE)
        items += [("S", settings), ("T", traffic)]
    return items


def case_snr(rng):
    items = []
    for target in (BASE, EPR4, (24, 20, -4, -8)):
        for shift in (model.bm_shift_rule(target), 4):
            settings = model.Settings(target=target, vit_bm_shift=shift)
            traffic = Traffic(rng)
            for snr in (6.0, 9.0, 12.0, 15.0, 20.0):
                traffic.sector(noisy_samples(rng, 96, target, snr), fault_rate=0.02)
                traffic.idle(GAP_IDLE)
            items += [("S", settings), ("T", traffic)]
    return items


def case_reset(rng):
    settings = model.Settings()
    items = [("S", settings)]
    first = Traffic(rng)
    first.sector(noisy_samples(rng, 30, BASE, 15.0))
    first.idle(100)
    first.sector(noisy_samples(rng, 25, BASE, 15.0), open_end=True)
    items += [("C", first), ("R", 3)]
    second = Traffic(rng)
    second.tag = 9
    second.sector(noisy_samples(rng, 12, BASE, 15.0))
    second.idle(GAP_IDLE)
    second.sector(noisy_samples(rng, 70, BASE, 15.0), open_end=True)
    items += [("C", second), ("R", 1)]
    third = Traffic(rng)
    third.sector(noisy_samples(rng, 1, BASE, 15.0))
    third.idle(GAP_IDLE)
    third.sector(noisy_samples(rng, 70, BASE, 15.0))
    third.idle(GAP_IDLE)
    items += [("T", third)]
    return items


def case_lol_declare(rng):
    """Loss-of-lock declarations at the detector input, one per sector and at random."""
    items = []
    settings = model.Settings(erase_guard=2, alt_erase_guard=0)
    traffic = Traffic(rng)
    traffic.idle(3)
    # (beats, clock of the declaration after the sector's first beat)
    plans = [(150, 100), (150, 30), (90, 66), (90, 67), (20, 25), (1, 2), (70, 70), (200, 199), (3, 3)]
    for beats, at in plans:
        traffic.sector(noisy_samples(rng, beats, settings.target, 14.0), fault_rate=0.03)
        traffic.declare(at - beats + 1)
        traffic.idle(GAP_IDLE + max(0, at - beats + 1))
    # in the clock the next sector starts at the minimum gap, and in that
    # sector's second clock, which must not reach the sector before
    traffic.sector(noisy_samples(rng, 40, settings.target, 14.0))
    traffic.idle(GAP_IDLE)
    traffic.declare(1)
    traffic.sector(noisy_samples(rng, 30, settings.target, 14.0), replay=True)
    traffic.idle(GAP_IDLE)
    traffic.sector(noisy_samples(rng, 12, settings.target, 14.0))
    traffic.declare(-10)
    traffic.idle(GAP_IDLE)
    # long after a sector has left the line
    traffic.sector(noisy_samples(rng, 10, settings.target, 14.0))
    traffic.idle(80)
    traffic.declare()
    traffic.idle(GAP_IDLE)
    items += [("S", settings), ("T", traffic)]

    settings = model.Settings(erase_guard=1, alt_erase_guard=3)
    traffic = Traffic(rng)
    traffic.idle(2)
    for _ in range(30):
        beats = int(rng.choice([1, 2, 5, 9, 40, 66, 67, 120]))
        traffic.sector(noisy_samples(rng, beats, settings.target, 14.0), replay=rng.random() < 0.3,
                       fault_rate=0.05)
        traffic.idle(GAP_IDLE + int(rng.choice([0, 0, 2, 30])))
    for clock in rng.choice(traffic.clocks(), size=25, replace=False).tolist():
        traffic.declared.add(int(clock))
    items += [("S", settings), ("T", traffic)]
    return items


CASES = {
    "random_sectors": (case_random_sectors, 101),
    "min_gap": (case_min_gap, 102),
    "erasure_guard": (case_erasure_guard, 103),
    "code_constrained": (case_code_constrained, 104),
    "extremes": (case_extremes, 105),
    "snr_sweep": (case_snr, 106),
    "reset_in_sector": (case_reset, 107),
    "lol_declare": (case_lol_declare, 108),
}
