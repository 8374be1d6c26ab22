import argparse
import dataclasses
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "model"))

import channel as ch  # noqa: E402
import crb_model as cm  # noqa: E402
from crb_model import (  # noqa: E402
    ALT_TR_MODE, BUF_CMD, BUF_STATUS, CNT_FAULT, CNT_REPLAY, CNT_SECTORS, COMMIT, CTRL, EQ_ADAPT_MASK,
    EQ_LMS, FE_AGC, FE_BLW, ID, IRQ_ENABLE, IRQ_STATUS, QUIET_FAULTS, SECT_BYTES, SECT_REPLAY,
    SECT_RETIMED, SECT_STATUS, SECT_SYNC_POS, SECTOR_BYTES, STATUS, SYNC_PATTERN,
)

# CHANNEL
RESPONSE = (1.0, 0.4, -0.1)
EQ_DELAY = 3  # symbols, reset equalizer table
PREAMBLE = 64
PAD = 24
SEED = 20261221

# FIELDS
ALL = 0xFFFFFFFF
CAPTURE_EN = 0x1
OP_REPLAY = 2
BUF_HELD = 2
BUF_LOCKED = 3
BUF_MASK = 0xFF0F  # state, pending, tag
SECT_SYNC_FOUND = 1 << 8
IRQ_SECTOR_DONE = 1 << 0
IRQ_REPLAY_DONE = 1 << 7
IRQ_ALL = 0x1FF
FLAG_FIRST = 1
FLAG_LAST = 2
FLAG_REPLAY = 4


class Stim:
    def __init__(self):
        self.lines = []
        self.clocks = 0

    def add(self, line, clocks=0):
        self.lines.append(line)
        self.clocks += clocks

    def note(self, text):
        self.add(f"NOTE {text}")

    def write(self, addr, value, strb=0xF):
        self.add(f"W {addr:03x} {value & ALL:08x} {strb:x}", 3)

    def read(self, addr, value, mask=ALL):
        self.add(f"R {addr:03x} {value & ALL:08x} {mask & ALL:08x}", 3)

    def poll(self, addr, value, mask=ALL, timeout=2000):
        self.add(f"P {addr:03x} {value & ALL:08x} {mask & ALL:08x} {timeout:x}", timeout)

    def text(self):
        budget = 2 * self.clocks + 2000
        return "\n".join([f"BUDGET {budget:x}"] + self.lines + ["END", ""])


# SECTOR
@dataclasses.dataclass
class Sector:
    data: np.ndarray
    codes: np.ndarray  # (beats, 8)
    mark_end: int


def make_sector(rng, count):
    """Written data, ADC codes at zero phase and zero frequency offset, no noise."""
    data = rng.integers(0, 256, size=count, dtype=np.uint8)
    pattern = cm.reset_value("SYNC_PATTERN")
    length = cm.reset_value("SYNC_CTRL") & 0x3F
    bits, mark_end = ch.sector_layout(data, PREAMBLE, pattern, length, PAD)
    total = -(-len(bits) // ch.LANES) * ch.LANES
    bits = np.concatenate((bits, np.resize(np.array(ch.PREAMBLE_UNIT, dtype=np.uint8), total - len(bits))))
    history = np.resize(np.array(ch.PREAMBLE_UNIT, dtype=np.uint8), 8)
    signal = ch.response_output(bits, RESPONSE, history)
    codes = ch.adc_codes(signal).reshape(-1, ch.LANES)
    return Sector(data, codes, mark_end)


def check_model(sector, count):
    """The model must recover the written data, so the case is a valid one."""
    lead = tail = 12
    codes = np.concatenate(
        (np.zeros((lead, ch.LANES), dtype=np.int64), sector.codes, np.zeros((tail, ch.LANES), dtype=np.int64))
    )
    gate = np.zeros(len(codes), dtype=bool)
    gate[lead : lead + len(sector.codes)] = True
    settings = cm.Settings()
    settings.sector_bytes = count
    results, _ = cm.main_path(codes, cm.sequence(gate).sideband(), settings)
    if len(results) != 1:
        raise cm.ModelError(f"the model finds {len(results)} sectors in the stream of one")
    frame = results[0].frame
    written = ch.bytes_to_bits(sector.data)
    if (frame.position != sector.mark_end + EQ_DELAY
            or frame.delivered_bits != len(written)
            or not np.array_equal(frame.nrz.reshape(-1)[: len(written)], written)
            or frame.erasure.reshape(-1)[: len(written)].any()):
        raise cm.ModelError("the model does not deliver the written data of the sector")


def expect_data(stim, data, tag, replay):
    """Decoder beats from the written bytes, one byte a beat, no erasure."""
    for k, byte in enumerate(data):
        flags = (FLAG_FIRST if k == 0 else 0) | (FLAG_LAST if k == len(data) - 1 else 0)
        flags |= FLAG_REPLAY if replay else 0
        stim.add(f"E {int(byte):02x} 00 {flags:x} {tag:02x}")


def play(stim, sector, lead=10, tail=12):
    stim.add(f"I {lead:x}", lead)
    for beat in sector.codes:
        stim.add(f"B 1 {cm.adc_word(beat):012x}", 1)
    stim.add(f"I {tail:x}", tail)


def check_sector(stim, sector, tag, status, sectors):
    stim.read(SECT_STATUS, status | tag)
    stim.read(SECT_SYNC_POS, sector.mark_end + EQ_DELAY)
    stim.read(SECT_BYTES, len(sector.data))
    stim.read(CNT_SECTORS, sectors)
    stim.read(CNT_FAULT, 0)


# TESTS
def test_reset(stim, rng):
    stim.note("inputs and reset unknown, then reset with the read gate high")
    stim.add("X 3", 3)
    stim.add("G 1")
    stim.add("RST 4", 7)
    stim.note("ID read in the first clock after the release")
    stim.read(ID, cm.reset_value("ID"))
    stim.add("RST 3", 6)
    stim.note("shadowed SYNC_PATTERN read in the first clock after the release")
    stim.read(SYNC_PATTERN, cm.reset_value("SYNC_PATTERN"))
    stim.add("RST 3", 6)
    stim.note("shadowed SECTOR_BYTES read in the first clock after the release")
    stim.read(SECTOR_BYTES, cm.reset_value("SECTOR_BYTES"))
    stim.note("every register of the reset table, read gate still high")
    for _, addr, value in cm.RESET_TABLE:
        if addr == BUF_CMD:  # write-only
            continue
        stim.read(addr, value)
    stim.add("G 0")
    stim.add("C 20", 20)
    stim.read(STATUS, cm.reset_value("STATUS"))


def test_sector(stim, rng, count, replay):
    check = make_sector(rng, count)
    check_model(check, count)
    stim.add("X 2", 2)
    stim.add("RST 3", 6)
    stim.note(f"settings for a live sector of {count} bytes and a held replay")
    for addr, value in QUIET_FAULTS:
        stim.write(addr, value)
    stim.write(ALT_TR_MODE, cm.TR_MODE_HELD)
    stim.write(CTRL, CAPTURE_EN)
    stim.write(SECTOR_BYTES, count)
    stim.write(IRQ_ENABLE, IRQ_SECTOR_DONE | IRQ_REPLAY_DONE)
    stim.write(COMMIT, 1)
    stim.poll(COMMIT, 0, 1, 100)
    stim.read(SECTOR_BYTES, count)

    stim.note("live sector, tag 0")
    expect_data(stim, check.data, 0, False)
    play(stim, check)
    stim.add("WD 800", 400)
    stim.poll(CNT_SECTORS, 1, ALL, 400)
    check_sector(stim, check, 0, SECT_SYNC_FOUND, 1)
    stim.read(BUF_STATUS, BUF_HELD, BUF_MASK)
    stim.add("Q 1")
    stim.read(IRQ_STATUS, IRQ_SECTOR_DONE, IRQ_ALL)
    stim.write(IRQ_STATUS, IRQ_ALL)
    stim.add("C 1", 1)
    stim.add("Q 0")
    if not replay:
        return

    stim.note("held replay of tag 0")
    expect_data(stim, check.data, 0, True)
    stim.write(BUF_CMD, OP_REPLAY)
    stim.add("WD 1000", 500)
    stim.poll(CNT_REPLAY, 1, ALL, 400)
    check_sector(stim, check, 0, SECT_SYNC_FOUND | SECT_REPLAY, 2)
    stim.read(BUF_STATUS, BUF_LOCKED, BUF_MASK)
    stim.add("Q 1")
    stim.read(IRQ_STATUS, IRQ_SECTOR_DONE | IRQ_REPLAY_DONE, IRQ_ALL)

    stim.note("retimed replay of tag 0 through the interpolator")
    stim.write(ALT_TR_MODE, cm.TR_MODE_RETIMED)
    stim.write(COMMIT, 1)
    stim.poll(COMMIT, 0, 1, 100)
    expect_data(stim, check.data, 0, True)
    stim.write(BUF_CMD, OP_REPLAY)
    stim.add("WD 1000", 500)
    stim.poll(CNT_REPLAY, 2, ALL, 400)
    check_sector(stim, check, 0, SECT_SYNC_FOUND | SECT_REPLAY | SECT_RETIMED, 3)
    stim.read(BUF_STATUS, BUF_LOCKED, BUF_MASK)

    # The loops adapt on a noiseless channel, so they must leave the data
    # intact. The main tap stays out of the LMS loop, which the gain loop
    # would otherwise fight.
    stim.note("live sector with the gain, baseline and LMS loops on, tag 1")
    second = make_sector(rng, count)
    check_model(second, count)
    stim.write(FE_AGC, 0x108)
    stim.write(FE_BLW, 0x106)
    stim.write(EQ_LMS, 0x18)
    stim.write(EQ_ADAPT_MASK, 0x3F7)
    stim.write(COMMIT, 1)
    stim.poll(COMMIT, 0, 1, 100)
    expect_data(stim, second.data, 1, False)
    play(stim, second)
    stim.add("WD 800", 400)
    stim.poll(CNT_SECTORS, 4, ALL, 400)
    check_sector(stim, second, 1, SECT_SYNC_FOUND, 4)


def main():
    parser = argparse.ArgumentParser(description="Stimulus files of the gate-level tests.")
    parser.add_argument("--out", required=True)
    parser.add_argument("--bytes", type=int, default=16)
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)

    cases = (
        ("reset", lambda stim, rng: test_reset(stim, rng)),
        ("sector", lambda stim, rng: test_sector(stim, rng, args.bytes, True)),
    )
    for name, test in cases:
        stim = Stim()
        test(stim, np.random.default_rng(SEED))
        with open(os.path.join(args.out, f"{name}.stim"), "w") as handle:
            handle.write(stim.text())


if __name__ == "__main__":
    main()
