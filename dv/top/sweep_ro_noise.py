#!/usr/bin/env python3
"""Sweep the reconstruct noise of RO devices enrolled at the nominal noise."""

import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "model"))

from igp_model import block, ro, vault  # noqa: E402

ENROLL_WORDS = block.ENROLL_WORDS
RECONSTRUCT_WORDS = block.DRAW_WORDS
OUTCOMES = ("trial0", "trial1", "trial2", "trial3", "trial4", "failed", "health")


def outcome(result):
    if result["status"] == "ERR_HEALTH":
        return "health"
    if result["status"] == "OK":
        return f"trial{result['trial']}"
    return "failed"


def sweep(lambdas, seeds, responses, gate):
    rng = np.random.default_rng([0x5E, 1])
    config = dict(ro.DEFAULTS, source=1, gate=gate)

    def words(count):
        return [int(w) for w in rng.integers(0, 1 << 32, count, dtype=np.uint64)]

    def seed64():
        return int(rng.integers(0, 1 << 63, dtype=np.uint64)) * 2 + 1

    # Enroll every device once at the nominal noise
    nominal = ro.sigma_fixed(ro.SIGMA_NOISE_MHZ)
    enrolled = []
    for seed in seeds:
        f_fix = ro.make_device(seed)
        counts, _ = ro.enroll_counts(f_fix, nominal, seed64(), gate=gate)
        result = vault.Vault(ro_config=dict(config)).enroll_ro(counts, words(ENROLL_WORDS))
        print(f"sweep: device {seed} enrolled {result['status']}, {result['class0']} class 0 bits",
              flush=True)
        if result["status"] == "OK":
            enrolled.append((seed, f_fix, list(result["record"])))

    # Reconstruct each at every noise level
    rows = []
    for lam in lambdas:
        sigma_mhz = lam * ro.SIGMA_PV_MHZ
        sigma = ro.sigma_fixed(sigma_mhz)
        tally = dict.fromkeys(OUTCOMES, 0)
        for seed, f_fix, record_words in enrolled:
            model = vault.Vault(ro_config=dict(config))
            for _ in range(responses):
                counts, _ = ro.reconstruct_counts(f_fix, sigma, seed64(), gate=gate)
                result = model.reconstruct_ro(counts, record_words, words(RECONSTRUCT_WORDS))
                tally[outcome(result)] += 1
        total = sum(tally.values())
        share = tally["failed"] / total if total else 0.0
        rows.append((lam, sigma_mhz, tally, share))
        print(f"sweep: lambda {lam:.4f} (sigma {sigma_mhz:.4f} MHz, {sigma:#x}): "
              f"{total} responses, failed {share:.1%}, "
              + ", ".join(f"{name} {tally[name]}" for name in OUTCOMES), flush=True)
    return rows


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--lambdas", default="0.10,0.12,0.14,0.16,0.18,0.20")
    parser.add_argument("--seeds", default="501,502,503,504")
    parser.add_argument("--responses", type=int, default=10)
    parser.add_argument("--gate", type=int, default=ro.GATE_MIN)
    args = parser.parse_args()
    lambdas = [float(x) for x in args.lambdas.split(",")]
    seeds = [int(x) for x in args.seeds.split(",")]
    sweep(lambdas, seeds, args.responses, args.gate)


if __name__ == "__main__":
    main()
