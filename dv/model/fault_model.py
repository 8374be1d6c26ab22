from dataclasses import dataclass

import numpy as np

import crb_model as cm

# FAULT KINDS AND RESPONSE BITS
SAT = 0
TA = 1
DROP = 2
LOL = 3
ERASE = 4
MASK_W = 8  # FLT_MASK field stride


@dataclass
class FaultSettings:
    """Active fault settings at their reset values."""

    flt_sat: int = 0x1008
    flt_ta: int = 0x00C80190
    alt_flt_ta: int = 0x00C80190
    flt_drop: int = 0x00100008
    flt_mask: int = 0x1E1F1F1F
    flt_holdoff: int = 0x8
    flt_span_merge: int = cm.reset_value("FLT_SPAN_MERGE")


@dataclass
class SectorFaults:
    active: np.ndarray  # (beats, 3): saturation, asperity, dropout
    flagged: np.ndarray  # (beats,)
    kinds: int  # SECT_STATUS [19:16] bits 0 to 2
    spans: list  # (first, last, kinds) of every defect span, overflow included


def detect(fullscale, envelope, baseline, replay, settings):
    """Saturation, asperity and dropout of the beats of one sector.

    fullscale is (beats, 8), envelope and baseline one value per beat, all as
    the front end measures them.
    """
    beats = len(envelope)
    active = np.zeros((beats, 3), dtype=bool)

    # Saturation
    count_limit = settings.flt_sat & 0xFF
    window = (settings.flt_sat >> 8) & 0xFF or 1
    counts = np.asarray(fullscale, dtype=np.int64).sum(axis=1)
    if count_limit:
        previous_full = False
        running = 0
        for n in range(beats):
            if n % window == 0:
                if n:
                    previous_full = running >= count_limit
                running = 0
            running += int(counts[n])
            active[n, SAT] = running >= count_limit or previous_full

    # Thermal asperity
    word = settings.alt_flt_ta if replay else settings.flt_ta
    set_level = cm.signed(word, 10)
    clear_level = cm.signed(word >> 16, 10)
    raised = False
    for n in range(beats):
        measure = cm.signed(int(baseline[n]), 10)
        if not raised and measure > set_level:
            raised = True
        elif raised and measure < clear_level:
            raised = False
        active[n, TA] = raised

    # Dropout
    threshold = settings.flt_drop & 0x3FF
    need = (settings.flt_drop >> 16) & 0xFF or 1
    run = 0
    for n in range(beats):
        run = run + 1 if int(envelope[n]) < threshold else 0
        active[n, DROP] = run >= need

    return active


def spans_of(active, settings):
    """Defect spans with the first beat moved back and nearby spans of a shared kind merged."""
    need = (settings.flt_drop >> 16) & 0xFF or 1
    distance = settings.flt_span_merge & 0xFF
    spans = []
    n = 0
    beats = len(active)
    while n < beats:
        if not active[n].any():
            n += 1
            continue
        start = n
        kinds = 0
        while n < beats and active[n].any():
            for kind in range(3):
                if active[n, kind]:
                    kinds |= 1 << kind
            n += 1
        first = start
        if active[start, DROP]:
            first = min(first, start - need + 1)
        if active[start, TA]:
            first = min(first, start - 1)
        floor = spans[-1][1] + 1 if spans else 0
        first = max(first, floor, 0)
        start_kinds = sum(1 << kind for kind in range(3) if active[start, kind])
        if spans and first <= spans[-1][1] + distance and start_kinds & spans[-1][2]:
            spans[-1] = (spans[-1][0], n - 1, spans[-1][2] | kinds)
        else:
            spans.append((first, n - 1, kinds))
    return spans


def sector_faults(codes, previous_beat, replay, fe_settings, settings):
    """Faults of one sector from its raw codes and the stream beat before it."""
    codes = np.asarray(codes, dtype=np.int64)
    stream = np.concatenate((np.asarray(previous_beat, dtype=np.int64)[None, :], codes))
    valid = np.ones(len(stream), dtype=np.int64)
    valid[0] = 0
    sb = cm.sb_pack(valid, 0, 0, int(replay))
    _, fullscale, envelope, baseline = cm.front_end(stream, sb, fe_settings)
    active = detect(fullscale[1:], envelope[1:], baseline[1:], replay, settings)
    erase = np.array([(settings.flt_mask >> (MASK_W * kind + ERASE)) & 1 for kind in range(3)],
                     dtype=bool)
    flagged = (active & erase[None, :]).any(axis=1)
    kinds = sum(1 << kind for kind in range(3) if active[:, kind].any())
    return SectorFaults(active, flagged, kinds, spans_of(active, settings))
