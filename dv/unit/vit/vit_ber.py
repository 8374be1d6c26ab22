import argparse
import math
import os
import sys
import time

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)
sys.path.insert(0, os.path.join(HERE, "..", "..", "model"))

import channel  # noqa: E402
import crb_model as model  # noqa: E402
import float_viterbi  # noqa: E402
import vit_tests  # noqa: E402
import vit_vectors  # noqa: E402

# The base channel and the EPR4 target 1 + D - D^2 - D^3 at 24 per unit. EPR4
# is the classic four-tap target: every branch uses f3, its five ideal levels
# put many equal metrics in front of the tie rules, and its peak of 96 leaves
# room for noise inside the 8-bit sample.
TARGETS = [(32, 13, -3, 0), (24, 24, -24, -24)]
BER_POINT = 1e-4
GAP_LIMIT_DB = 0.5
SECTOR_BEATS = 512
SECTORS = 245  # about a million bits per SNR point
SNR_STEPS_DB = (-0.5, 0.0, 0.5, 1.0, 1.5, 2.0)  # around the union-bound estimate
SEED = 4242


def union_bound_snr(target):
    sigma = model.expected_sigma(target, BER_POINT)
    return 10 * math.log10(sum(t * t for t in target) / sigma**2)


def crossing(snrs, bers):
    """SNR where log10(BER) falls through BER_POINT, or None if not bracketed."""
    for k in range(len(snrs) - 1):
        high, low = bers[k], bers[k + 1]
        if high >= BER_POINT > low:
            if low <= 0:
                return None
            a, b = math.log10(high), math.log10(low)
            return snrs[k] + (math.log10(BER_POINT) - a) / (b - a) * (snrs[k + 1] - snrs[k])
    return None


def build(rng):
    """Vectors of every target and SNR point, with the bits and real samples kept."""
    items = []
    points = []
    for target in TARGETS:
        settings = model.Settings(target=target, vit_bm_shift=model.bm_shift_rule(target, BER_POINT))
        items.append(("S", settings))
        estimate = union_bound_snr(target)
        for step in SNR_STEPS_DB:
            snr = round(estimate + step, 2)
            traffic = vit_vectors.Traffic(rng)
            bits = channel.random_bits(rng, SECTORS * SECTOR_BEATS * 8).reshape(SECTORS, -1)
            real = np.zeros(bits.shape)
            for k in range(SECTORS):
                real[k], quantized = channel.equalized_samples(bits[k], target, snr, rng)
                traffic.sector(quantized, late=False)
                traffic.idle(vit_vectors.GAP_IDLE)
            items.append(("T", traffic))
            points.append((target, settings.vit_bm_shift, snr, bits, real))
    return items, points


def read_dump(path):
    rows = np.loadtxt(path, dtype=str, ndmin=2)
    bits = np.array([int(v, 16) for v in rows[:, 0]], dtype=np.int64)
    return ((bits[:, None] >> np.arange(8)) & 1).astype(np.uint8).reshape(-1)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--sim", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--table", required=True)
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)
    start = time.time()

    items, points = build(np.random.default_rng(SEED))
    prefix = os.path.join(args.out, "ber")
    vit_vectors.write_case(prefix, items)
    dump = prefix + ".dump"
    if os.path.exists(dump):
        os.remove(dump)
    exact, text = vit_tests.run_sim(args.sim, prefix, SEED, dump)
    if not os.path.exists(dump):
        print(text)
        print("test-vit-ber: FAIL, the simulation left no output")
        return 1
    decided = read_dump(dump)
    total = sum(p[3].size for p in points)
    if decided.size != total:
        print("test-vit-ber: FAIL, %d output bits for %d sent" % (decided.size, total))
        return 1

    rows = []
    offset = 0
    for target, shift, snr, bits, real in points:
        rtl = decided[offset : offset + bits.size].reshape(bits.shape)
        offset += bits.size
        reference = float_viterbi.decode(real, target)
        rows.append((target, shift, snr, bits.size, int((rtl != bits).sum()), int((reference != bits).sum())))

    lines = ["Viterbi BER against the floating-point Viterbi (make test-vit-ber)", ""]
    lines.append("%-22s %5s %8s %9s %10s %10s" % ("target", "shift", "SNR dB", "bits", "BER RTL", "BER float"))
    for target, shift, snr, count, rtl_errors, float_errors in rows:
        lines.append(
            "%-22s %5d %8.2f %9d %10.3e %10.3e"
            % (str(target), shift, snr, count, rtl_errors / count, float_errors / count)
        )
    lines += ["", "%-22s %12s %12s %8s %6s" % ("target", "RTL SNR dB", "float SNR dB", "gap dB", "result")]
    passed = exact
    for target in TARGETS:
        mine = [r for r in rows if r[0] == target]
        snrs = [r[2] for r in mine]
        rtl_snr = crossing(snrs, [r[4] / r[3] for r in mine])
        float_snr = crossing(snrs, [r[5] / r[3] for r in mine])
        if rtl_snr is None or float_snr is None:
            passed = False
            shown = ["-" if v is None else "%.2f" % v for v in (rtl_snr, float_snr)]
            lines.append("%-22s %12s %12s %8s %6s" % (str(target), shown[0], shown[1], "-", "FAIL"))
            continue
        gap = rtl_snr - float_snr
        ok = gap <= GAP_LIMIT_DB
        passed &= ok
        lines.append("%-22s %12.2f %12.2f %8.2f %6s" % (str(target), rtl_snr, float_snr, gap, "PASS" if ok else "FAIL"))
    lines.append("")
    lines.append("SNR is 10 log10(sum f_k^2 / sigma^2) at the Viterbi input, BER at %.0e, limit %.1f dB." % (BER_POINT, GAP_LIMIT_DB))
    lines.append("Bit-exact against the model on the same vectors: %s" % ("yes" if exact else "NO"))
    with open(args.table, "w") as table:
        table.write("\n".join(lines) + "\n")
    print("\n".join(lines))
    if not exact:
        print("\n".join(l for l in text.splitlines() if "MISMATCH" in l or "tb_crb_vit:" in l))
    print("test-vit-ber: %s in %.0f s" % ("PASS" if passed else "FAIL", time.time() - start))
    return 0 if passed else 1


if __name__ == "__main__":
    sys.exit(main())
