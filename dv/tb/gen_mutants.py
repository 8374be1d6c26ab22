import crb_model as cm
import gen_retry as gr

# gen_top's namespace, filled by register()
top_space = {}


def test_held_lock(stim, rng):
    """Held replays of clean captures with the timing loop closed.

    A held pass runs the live schedule with a move of 0 and judges lock on
    the replayed samples, so the replay of a clean capture whose live pass
    locked is expected to report lock as well, and both deliver the written
    data.
    """
    import gen_loops as gl

    delay = gr.retimed_setup(stim, gr.RETIMED_BYTES)
    stim.write(gr.cm.ALT_TR_MODE, gr.cm.TR_MODE_HELD)
    stim.write(cm.FLT_LOL, gr.QUIET[cm.FLT_LOL])
    stim.commit()
    stim.write(gr.top.CTRL, gr.CAPTURE_EN)
    for phase in (-0.5, 0.25):
        channel = gl.Channel(phase=phase, ppm=200.0, seed=int(rng.integers(1, 1 << 30)))
        data, sector_bits = gr.closed_sector(stim, rng, f"held_lock_{phase:+.2f}", channel,
                                             check_lock=True)
        tag = stim.next_tag
        stim.next_tag = (tag + 1) % gr.cm.TAG_MOD
        stim.note(f"capture at {phase:+.2f} UI, held replay")
        stim.add("XWCLR")
        gr.expect_written(stim, data, tag, False, gr.CLEAN)
        gr.play_closed(stim, sector_bits, delay)
        stim.add("WXW 8000", 8000)
        stim.add("XWCHK 0 0 0")
        stim.poll(gr.top.SECT_STATUS, tag | gr.top.SECT_LOCKED, 0xFF | gr.cm.SECT_REPLAY | gr.top.SECT_LOCKED)
        stim.add("XWCLR")
        gr.expect_written(stim, data, tag, True, gr.CLEAN)
        gr.command(stim, gr.REPLAY, tag)
        stim.add("WXW 12000", 12000)
        stim.add("XWCHK 0 0 0")
        stim.poll(gr.top.SECT_STATUS, tag | gr.cm.SECT_REPLAY | gr.top.SECT_LOCKED,
                  0xFF | gr.cm.SECT_REPLAY | gr.SECT_RETIMED | gr.top.SECT_LOCKED)
        gr.command(stim, gr.RELEASE, tag)


MUTANT_TESTS = {
    "held_lock": test_held_lock,
}


def register(space):
    """Add the tests written for surviving mutants to gen_top's table."""
    top_space.update(space)
    space["TESTS"].update(MUTANT_TESTS)
