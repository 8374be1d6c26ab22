import argparse
import os
import subprocess
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import vit_vectors  # noqa: E402


def run_sim(sim, prefix, seed, dump=None):
    """Run the testbench on one case; True when it reports a pass."""
    args = [
        sim,
        "+verilator+rand+reset+2",
        "+verilator+seed+%d" % seed,
        "+vectors=" + prefix + ".vec",
        "+expected=" + prefix + ".exp",
        "+max_cycles=%d" % (2 * sum(1 for _ in open(prefix + ".vec")) + 10000),
    ]
    if dump:
        args.append("+dump=" + dump)
    with open(prefix + ".log", "w") as log:
        result = subprocess.run(args, stdout=log, stderr=subprocess.STDOUT)
    text = open(prefix + ".log").read()
    passed = result.returncode == 0 and "tb_crb_vit: PASS" in text
    return passed, text


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--sim", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--case", action="append")
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)

    failed = []
    for name, (build, seed) in vit_vectors.CASES.items():
        if args.case and name not in args.case:
            continue
        prefix = os.path.join(args.out, name)
        vit_vectors.write_case(prefix, build(np.random.default_rng(seed)))
        passed, text = run_sim(args.sim, prefix, seed)
        summary = [line for line in text.splitlines() if line.startswith("tb_crb_vit:")]
        print("%-4s %-18s %s" % ("PASS" if passed else "FAIL", name, summary[-1] if summary else "no report"))
        if not passed:
            failed.append(name)
            for line in text.splitlines()[:25]:
                print("     " + line)
    if failed:
        print("test-vit: FAIL " + " ".join(failed))
        return 1
    print("test-vit: PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
