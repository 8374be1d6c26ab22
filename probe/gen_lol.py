"""Probe run by hand, not part of the suite: fresh draws of the loss-of-lock and recovery classes."""
import argparse
import json
import multiprocessing
import os
import re
import sys

import numpy as np

PROBE_SEED = 35035
LOCATE = None  # sector name and first counted symbol
POINTS = (("mid", 0.0), ("peak", None))  # peak phase is taken from the tree


def load(tree):
    for folder in ("dv/tb", "dv/model"):
        sys.path.insert(0, os.path.join(os.path.abspath(tree), folder))
    global cm, gl, gr, gs, rv, st, asp, top, ch
    import gen_top as top  # fills the namespace that the other generators share
    import channel as ch
    import crb_model as cm
    import gen_aspspread as asp
    import gen_loops as gl
    import gen_recover as rv
    import gen_retry as gr
    import gen_slipdecl as gs
    import gen_sliptail as st


def point_phase(point):
    return 0.0 if point == "mid" else gl.PEAK_PHASE


# SECTOR PLAY AND COUNTS
def judged_play(stim, delay, data, sector, allowed, tau=None):
    """Play one sector and log its counts. Every check logs and none stops the run.

    Wrong bits unerased are counted over the whole sector. Erasures and
    wrong bits are also counted outside the allowed lanes.
    """
    tag = stim.take_tag()
    stim.add("XWCLR")
    if LOCATE and sector.name == LOCATE[0]:
        # Bytes ahead of the located symbol go to the scoreboard unjudged,
        # so the counts and the list of wrong bits start there.
        for k, byte in enumerate(data):
            flags = int(k == 0) | int(k == len(data) - 1) << 1
            if sector.mark_end + 1 + cm.LANES * (k + 1) <= LOCATE[1]:
                stim.add(f"XE {int(byte):02x} 00 {flags:x} {tag:02x}")
            else:
                stim.add(f"XW {int(byte):02x} {allowed[k]:02x} {flags:x} {tag:02x}")
    else:
        gr.expect_written(stim, data, tag, False, allowed)
    rv.play_sector(stim, sector, delay, tau)
    stim.add("WXW 8000", 4000)
    stim.add("XWCHK 0 0 0")
    stim.poll(gr.top.SECT_STATUS, tag | gr.top.SECT_SYNC_FOUND,
              0xFF | gr.top.SECT_SYNC_FOUND | gs.SECT_SYNC_MISS | gs.SECT_SHORT | cm.SECT_REPLAY,
              timeout=4000)
    stim.add(f"RRANGE {gr.top.SECT_STATUS:03x} 0 {gl.ALL:x} {gl.ALL:x}", 4)
    stim.add(f"RRANGE {gr.top.SECT_BYTES:03x} 0 {gl.ALL:x} {gl.ALL:x}", 4)
    stim.write(gr.top.IRQ_STATUS, gs.IRQ_ALL)


def recovery_lanes(sector, earliest, judged):
    """Lanes where erasures and wrong bits are allowed: from earliest to the judged symbol."""
    masks = []
    for k in range(st.SECTOR_DATA_BYTES):
        mask = 0
        for lane in range(cm.LANES):
            symbol = sector.mark_end + 1 + cm.LANES * k + lane
            if earliest <= symbol < judged:
                mask |= 1 << lane
        masks.append(mask)
    return masks


def asperity_end(sector, first):
    floor = gl.ASPERITY_END * ch.preamble_peak(sector.channel.pw50, sector.channel.amplitude)
    end = gr.asperity_end(first, st.TAIL_AMPLITUDE, floor, rv.ASPERITY_RISE, st.TAIL_TAU)
    judged = end + rv.RECOVERY_SYMBOLS + rv.RECOVERY_MARGIN
    if judged + 256 > rv.DATA_START + cm.LANES * st.SECTOR_DATA_BYTES:
        raise cm.ModelError(f"{sector.name}: the asperity ends too late in the sector")
    return end, judged


# CLASSES
def half_file(stim, rng, point, count, prefix):
    """Steps of half a UI either way at data symbols 1,200 to 2,400."""
    phase = point_phase(point)
    delay = rv.reset_setup(stim, blw=False, adapt_start=None, phase=phase)
    guard = stim.active.erase_guard
    draws = []
    for draw in range(count):
        step = st.HALF_STEPS_UI[int(rng.integers(0, 2))]
        name = f"{prefix}_{draw:02d}"
        position = int(rng.integers(st.HALF_FIRST[0], st.HALF_FIRST[1] + 1))
        first = rv.DATA_START + position
        data, sector = st.draw_sector(rng, name, [(gl.EVENT_PHASE, first, first, step, 0.0)], phase)
        allowed = gs.erasable_from(sector, first, delay, guard, st.SECTOR_DATA_BYTES)
        stim.note(f"PROBE {name}")
        judged_play(stim, delay, data, sector, allowed)
        draws.append(dict(name=name, kind="half", point=point, step=step, position=position,
                          symbol=first, ppm=sector.channel.ppm,
                          start=sector.channel.phase - phase, delay=delay))
    return draws


def tail_file(stim, rng, point, count, prefix):
    """The recovery asperity at data symbols 1,000 to 1,150 and a step 450 to 850 symbols later."""
    phase = point_phase(point)
    delay = rv.reset_setup(stim, blw=True, adapt_start=0, phase=phase)
    guard = stim.active.erase_guard
    draws = []
    for draw in range(count):
        step = st.TAIL_STEPS_UI[int(rng.integers(0, len(st.TAIL_STEPS_UI)))]
        name = f"{prefix}_{draw:02d}"
        position = int(rng.integers(rv.ASPERITY_FIRST[0], rv.ASPERITY_FIRST[1] + 1))
        first = rv.DATA_START + position
        after = int(rng.integers(st.TAIL_STEP_AFTER[0], st.TAIL_STEP_AFTER[1] + 1))
        events = [(gl.EVENT_ASPERITY, first, first, st.TAIL_AMPLITUDE, rv.ASPERITY_RISE),
                  (gl.EVENT_PHASE, first + after, first + after, step, 0.0)]
        data, sector = st.draw_sector(rng, name, events, phase)
        end, _ = asperity_end(sector, first)
        # Erasures from the step on count as outside, so that their number
        # gives the declaration apart from the asperity's own erasures.
        allowed = recovery_lanes(sector, gs.erase_start(first, delay, guard), first + after)
        stim.note(f"PROBE {name}")
        judged_play(stim, delay, data, sector, allowed, st.TAIL_TAU)
        draws.append(dict(name=name, kind="tail", point=point, step=step, position=position,
                          symbol=first, step_position=position + after,
                          step_symbol=first + after, end=end, ppm=sector.channel.ppm,
                          start=sector.channel.phase - phase, delay=delay))
    return draws


def alone_file(stim, rng, point, count, prefix):
    """The recovery asperity alone at data symbols 1,000 to 1,150, judged as the recovery target."""
    phase = point_phase(point)
    delay = rv.reset_setup(stim, blw=True, adapt_start=0, phase=phase)
    guard = stim.active.erase_guard
    stim.add("XREC")
    draws = []
    for draw in range(count):
        name = f"{prefix}_{draw:02d}"
        position = int(rng.integers(rv.ASPERITY_FIRST[0], rv.ASPERITY_FIRST[1] + 1))
        first = rv.DATA_START + position
        events = [(gl.EVENT_ASPERITY, first, first, st.TAIL_AMPLITUDE, rv.ASPERITY_RISE)]
        data, sector = st.draw_sector(rng, name, events, phase)
        end, judged = asperity_end(sector, first)
        earliest = min(first - rv.CLEAN_AHEAD, first - cm.LANES * (guard + 1) - delay)
        stim.note(f"PROBE {name}")
        judged_play(stim, delay, data, sector, recovery_lanes(sector, earliest, judged),
                    st.TAIL_TAU)
        draws.append(dict(name=name, kind="alone", point=point, position=position, symbol=first,
                          end=end, judged=judged, ppm=sector.channel.ppm,
                          start=sector.channel.phase - phase, delay=delay))
    return draws


def spread_file(stim, rng, point, count, prefix):
    """The recovery asperity at data symbols 350 to 770, -200 to +200 ppm, from within 0.5 UI."""
    phase = point_phase(point)
    delay = rv.reset_setup(stim, blw=True, adapt_start=0, phase=phase)
    stim.add("XREC")
    draws = []
    for draw in range(count):
        name = f"{prefix}_{draw:02d}"
        position = int(rng.integers(asp.SPREAD_FIRST[0], asp.SPREAD_FIRST[1] + 1))
        ppm = float(rng.uniform(-asp.SPREAD_PPM, asp.SPREAD_PPM))
        data, sector, start, first, end, judged = asp.asperity_sector(rng, name, position, ppm,
                                                                      phase)
        stim.note(f"PROBE {name}")
        judged_play(stim, delay, data, sector,
                    recovery_lanes(sector, first - rv.CLEAN_AHEAD, judged), asp.TAU)
        draws.append(dict(name=name, kind="spread", point=point, position=position, symbol=first,
                          end=end, judged=judged, ppm=ppm, start=start, delay=delay))
    return draws


CLASSES = {"half": half_file, "tail": tail_file, "alone": alone_file, "spread": spread_file}


def write_file(out, name, kind, point, count, locate=None):
    global LOCATE
    LOCATE = locate
    rng = np.random.default_rng([PROBE_SEED] + list(name.encode()))
    stim = top.Stim(name)
    draws = CLASSES[kind](stim, rng, point, count, name)
    if locate:
        name = f"{locate[0]}_from{locate[1]}"
    with open(os.path.join(out, f"{name}.stim"), "w") as handle:
        handle.write(stim.text())
    with open(os.path.join(out, f"{name}.json"), "w") as handle:
        json.dump(draws, handle, indent=1)
    return f"{name}: {len(draws)} sectors, about {stim.clocks} clocks"


# LOG SUMMARY
WRITTEN = re.compile(r"WRITTEN: (\d+) wrong bits not erased, (\d+) wrong and erased, (\d+) wrong "
                     r"outside the defect, (\d+) erased, (\d+) erased outside the defect")
FIELD = re.compile(r"register 0x([0-9a-f]{3}) field (\d+),")
WRONG_BIT = re.compile(r"WRITTEN: data bit (\d+) of \d+ wrong(, erased)?")
RECOVERY = re.compile(r"RECOVERY (\S+): .*worst excursion ([0-9.]+) UI, tentative errors (\d+): "
                      r"\s*(RECOVERED|NOT RECOVERED)")


def parse_log(path):
    sectors, recovery, current = {}, {}, None
    with open(path) as handle:
        for line in handle:
            found = re.search(r"NOTE PROBE (\S+)|\] PROBE (\S+)$", line.strip())
            if "PROBE " in line and found:
                current = found.group(1) or found.group(2)
                sectors[current] = dict(fields=[], bits=[])
                continue
            found = RECOVERY.search(line)
            if found:
                recovery[found.group(1)] = (float(found.group(2)), int(found.group(3)),
                                            found.group(4) == "RECOVERED")
                continue
            if current is None:
                continue
            found = WRONG_BIT.search(line)
            if found:
                if not found.group(2):
                    sectors[current]["bits"].append(int(found.group(1)))
                continue
            found = WRITTEN.search(line)
            if found and "counts" not in sectors[current]:
                sectors[current]["counts"] = [int(value) for value in found.groups()]
                continue
            found = FIELD.search(line)
            if found:
                sectors[current]["fields"].append((int(found.group(1), 16), int(found.group(2))))
    return sectors, recovery


def judge(draw, seen, recovery):
    """One draw's outcome, or the reason it cannot be judged."""
    if seen is None or "counts" not in seen or len(seen["fields"]) < 2:
        return dict(unjudged="no complete record in the log")
    clear, wrong_erased, outside_wrong, erased, outside_erased = seen["counts"]
    status = seen["fields"][0][1]
    result = dict(clear=clear, erased=erased, outside_erased=outside_erased,
                  outside_wrong=outside_wrong, status=status, bytes=seen["fields"][1][1],
                  lol=bool(status & gs.SECT_LOL), bits=seen["bits"][:6])
    data_bits = cm.LANES * st.SECTOR_DATA_BYTES
    if draw["kind"] in ("half", "tail") and result["lol"]:
        # The declaration erases from 65 beats before the beat that first
        # carries the fault to the end of the sector, and the decided
        # symbols trail the front-end beats by the equalizer delay. In the
        # tail class only the erasures from the step on are counted, so a
        # declaration whose reach covers the step is only known to be early.
        step_symbol = draw.get("step_symbol", draw["symbol"])
        lol_erased = erased if draw["kind"] == "half" else outside_erased
        first_erased = rv.DATA_START + data_bits - lol_erased
        if draw["kind"] == "tail" and first_erased <= step_symbol:
            result["declared_within"] = True
        elif lol_erased:
            result["declared"] = (first_erased + draw["delay"] - step_symbol) / cm.LANES \
                + cm.LOL_REACH
    if draw["kind"] in ("alone", "spread"):
        result["recovery"] = recovery.get(draw["name"])
    return result


def summarise(out):
    rows = []
    for path in sorted(os.listdir(out)):
        if not path.endswith(".json"):
            continue
        name = path[:-5]
        log = os.path.join(out, f"{name}.log")
        with open(os.path.join(out, path)) as handle:
            draws = json.load(handle)
        if os.path.exists(log):
            sectors, recovery = parse_log(log)
        else:
            sectors, recovery = {}, {}
        for draw in draws:
            rows.append((draw, judge(draw, sectors.get(draw["name"]), recovery)))

    if not rows:
        print(f"no draws found in {out}")
        return 1
    groups = {}
    for draw, result in rows:
        groups.setdefault((draw["kind"], draw["point"]), []).append((draw, result))
    for (kind, point), members in sorted(groups.items()):
        ran = [(d, r) for d, r in members if "unjudged" not in r]
        unerased = [(d, r) for d, r in ran if r["clear"]]
        if kind in ("half", "tail"):
            false_lol = []
            missed = []
        else:
            false_lol = [(d, r) for d, r in ran if r["lol"]]
            missed = [(d, r) for d, r in ran
                      if r["outside_erased"] or r["outside_wrong"] or r["recovery"] is None
                      or not r["recovery"][2]]
        not_lost = [(d, r) for d, r in ran if kind == "half" and not r["lol"]]
        short = [(d, r) for d, r in ran if r["bytes"] != st.SECTOR_DATA_BYTES]
        print(f"{kind} {point}: {len(ran)} of {len(members)} judged, {len(unerased)} with wrong "
              f"bits unerased ({sum(r['clear'] for _, r in unerased)} bits), "
              f"{len(false_lol)} false loss of lock, {len(missed)} miss the recovery target, "
              f"{len(not_lost)} half-UI steps not declared, {len(short)} short")
        delays = sorted(r["declared"] for _, r in ran if "declared" in r)
        early = sum(1 for _, r in ran if r.get("declared_within"))
        lost = sum(1 for _, r in ran if r["lol"])
        if kind in ("half", "tail"):
            text = f"  {lost} declared"
            if early:
                text += f", {early} with erasures from before the step"
            if delays:
                text += (f", {len(delays)} placed from the erasure extent at {delays[0]:.0f} to "
                         f"{delays[-1]:.0f} beats after the step (median "
                         f"{delays[len(delays) // 2]:.0f})")
            print(text)
    print()
    for draw, result in rows:
        bad = ("unjudged" in result or result["clear"] or result["bytes"] != st.SECTOR_DATA_BYTES
               or (draw["kind"] in ("alone", "spread")
                   and (result["lol"] or result["outside_erased"] or result["outside_wrong"]
                        or result["recovery"] is None or not result["recovery"][2]))
               or (draw["kind"] == "half" and not result["lol"]))
        if not bad:
            continue
        text = f"{draw['kind']} {draw['point']} {draw['name']}: start {draw['start']:+.3f} UI, " \
               f"{draw['ppm']:+.1f} ppm"
        if draw["kind"] == "half":
            text += f", step {draw['step']:+.2f} UI at data symbol {draw['position']}"
        else:
            text += f", asperity at data symbol {draw['position']}"
        if draw["kind"] == "tail":
            text += (f", step {draw['step']:+.2f} UI at data symbol {draw['step_position']} "
                     f"({draw['step_symbol'] - draw['symbol']} after)")
        if "unjudged" in result:
            print(f"{text}: {result['unjudged']}")
            continue
        text += (f"; seen: {result['clear']} wrong unerased, {result['erased']} erased, "
                 f"{result['outside_erased']} erased outside, {result['outside_wrong']} wrong "
                 f"outside, status 0x{result['status']:06x}, {result['bytes']} bytes")
        if "declared" in result:
            text += f", declared about {result['declared']:.0f} beats after the step"
        elif result.get("declared_within"):
            text += ", erased from before the step"
        if result.get("recovery"):
            worst, errors, recovered = result["recovery"]
            text += f", recovery {worst:.3f} UI, {errors} tentative errors"
        if result["bits"]:
            text += f", first wrong bits unerased (data bit) {result['bits']}"
        print(text)
    unjudged = sum(1 for _, result in rows if "unjudged" in result)
    if unjudged:
        print(f"{unjudged} draws have no complete record in their logs")
    return int(unjudged != 0)


def main():
    parser = argparse.ArgumentParser(description="fresh draws of the loss-of-lock classes")
    parser.add_argument("--tree", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--jobs", type=int, default=1)
    parser.add_argument("--per-file", type=int, default=8)
    parser.add_argument("--count", action="append", default=[],
                        help="class=sectors per operating point, e.g. half=48")
    parser.add_argument("--summarise", action="store_true")
    parser.add_argument("--locate", action="append", default=[],
                        help="sector:symbol, count that sector's bits from the symbol on")
    args = parser.parse_args()
    load(args.tree)
    if args.summarise:
        return summarise(args.out)

    os.makedirs(args.out, exist_ok=True)
    if args.locate:
        # Every sector of the file up to the located one is played again, so
        # that the loops reach it in the same state.
        jobs = []
        for item in args.locate:
            sector, symbol = item.split(":")
            kind, point, index, draw = sector.split("_")
            jobs.append((f"{kind}_{point}_{index}", kind, point, int(draw) + 1,
                         (sector, int(symbol))))
        with multiprocessing.get_context("fork").Pool(max(args.jobs, 1)) as pool:
            for run in [pool.apply_async(write_file, (args.out,) + job) for job in jobs]:
                print(run.get(), flush=True)
        return
    counts = dict(half=640, tail=480, alone=80, spread=480)
    for item in args.count:
        kind, value = item.split("=")
        counts[kind] = int(value)
    jobs = []
    for kind, total in counts.items():
        for point, _ in POINTS:
            for index, start in enumerate(range(0, total, args.per_file)):
                jobs.append((f"{kind}_{point}_{index}", kind, point,
                             min(args.per_file, total - start)))
    context = multiprocessing.get_context("fork")
    with context.Pool(max(args.jobs, 1)) as pool:
        runs = [pool.apply_async(write_file, (args.out,) + job) for job in jobs]
        for run in runs:
            print(run.get(), flush=True)


if __name__ == "__main__":
    sys.exit(main())
