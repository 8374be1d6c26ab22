import numpy as np

import channel as ch
import crb_model as cm
import fault_model as fm
import gen_retry as gr

# SECTORS
BYTES = 40
PREAMBLE = 64
LONG_BYTES = 200  # the sector that a reset cuts
RESET_CLOCKS = 3

# Clock after the release in which the gate is first sampled high, or held
# high through the reset, with the low clocks before the sector that follows.
RISES = ((1, 1), (2, None), (3, None), ("held", 8))
STATES = ("idle", "live sector", "replay pass")


def clean_sector(stim, rng, count):
    """A sector that no detector flags at the reset fault settings, whatever beat precedes it."""
    settings = fm.FaultSettings()
    for _ in range(20):
        sector = gr.top.make_sector(rng, gr.top.random_data(rng, count), preamble=PREAMBLE,
                                    check_data=False)
        if all(fm.sector_faults(sector.codes, np.full(cm.LANES, code), False, stim.active,
                                settings).kinds == 0
               for code in (cm.ADC_MIN, 0, cm.ADC_MAX)):
            return sector
    raise cm.ModelError("reset_gate_edge: no clean sector in 20 draws")


def check_written(result, sector):
    """The model delivers the written bytes from the first data bit on."""
    frame = result.frame
    bits = ch.bytes_to_bits(sector.data)
    if not frame.found or frame.delivered_bits < len(bits):
        raise cm.ModelError("reset_gate_edge: the model does not deliver the written bytes")
    got = frame.nrz.reshape(-1)[: len(bits)]
    if not np.array_equal(got, bits) or frame.erasure.reshape(-1)[: len(bits)].any():
        raise cm.ModelError("reset_gate_edge: the model data differ from the written bytes")


def reset(stim, held):
    stim.reset(RESET_CLOCKS)
    if held:
        stim.lines[-1] = f"RSTH {RESET_CLOCKS:x}"
    stim.replays = 0
    stim.cmd_errors = 0


# STATE AT THE RESET
def cut_live_sector(stim, rng):
    """A long sector whose gate is still high when the reset comes."""
    sector = clean_sector(stim, rng, LONG_BYTES)
    stim.segment([sector])
    stim.add("WV 800", 200)
    stim.wait(20)


def cut_replay_pass(stim, rng):
    """A held replay pass that is delivering when the reset comes."""
    gr.setup(stim, BYTES)
    [(captured, codes)] = gr.live(stim, gr.top.make_sector(rng, gr.top.random_data(rng, BYTES)))
    stim.wait_sectors()
    gr.check_all(stim)
    cut = gr.model_pass(codes, captured.tag, stim.active)
    gr.expect_beats(stim, cut.frame, captured.tag, True)
    gr.command(stim, gr.REPLAY, captured.tag)
    stim.add("WRPL 4000", 200)
    stim.wait(8)


# GATE AFTER THE RELEASE
def play_after_release(stim, rng, rise, low):
    """Reset, then the gate from the first clock after the release, checked against the model."""
    sector = clean_sector(stim, rng, BYTES)
    if low is None:
        parts = [("low", rise - 1), sector]
    else:
        ignored = clean_sector(stim, rng, BYTES)
        parts = [("high", ignored.codes), ("low", low), sector]

    reset(stim, rise == "held")
    results, _ = stim.segment(parts, lead=0, emit_lead=False)
    stim.read(gr.top.CNT_SECTORS, 0)

    if len(results) != 1 or results[0].late:
        raise cm.ModelError("reset_gate_edge: the model does not start exactly one sector on time")
    check_written(results[0], sector)
    stim.wait_sectors()
    stim.check_status()
    stim.check_irq()
    gr.buffer_is(stim, gr.HELD, results[0].tag)


def test_reset_gate_edge(stim, rng):
    """The read gate in the first clocks after a reset.

    The block is reset while idle, while a live sector is delivering with
    its gate high, and while a held replay pass is delivering. After the
    release the gate is low and is first sampled high in clock 1, 2 or 3,
    or it is held high through the reset. A gate high in clock 1 counts as
    already high and starts no sector, so it carries a whole sector with
    its mark, which must not be delivered, and the sector after it starts
    only on its own rise. A gate first sampled high in clock 2 or 3 starts
    its sector there. The first clock after the release also carries an
    APB read.
    """
    for state in STATES:
        for rise, low in RISES:
            when = "held high through the reset" if rise == "held" else f"first high in clock {rise}"
            stim.note(f"reset during {state}, gate {when} after the release")
            if state == "live sector":
                cut_live_sector(stim, rng)
            elif state == "replay pass":
                cut_replay_pass(stim, rng)
            play_after_release(stim, rng, rise, low)


TESTS = {
    "reset_gate_edge": test_reset_gate_edge,
}


def register(space):
    """Add the read gate test to gen_top's table."""
    space["TESTS"].update(TESTS)
