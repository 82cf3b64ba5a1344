#!/usr/bin/env python3
"""Measure the RM symbol error rate on the SRAM and RO models and bound the key error rate."""

import argparse
import math
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from igp_model import block, health, rm, ro, rs, sram  # noqa: E402

N = 44
K = 32
T = 6
SYMBOL_BITS = 128
CELLS = sram.CELLS
TARGET = 1e-9
WEIGHTS = np.array(block.WEIGHTS)
HADAMARD = np.array([[1 - 2 * (bin(u & k).count("1") & 1) for u in range(128)]
                     for k in range(128)])
RM_TABLE = np.array([rm.encode(s) for s in range(256)], dtype=np.uint8)


def block_error(p_symbol, n=N, t=T):
    """Return sum over i > t of C(n, i) p^i (1 - p)^(n - i)."""
    return sum(math.comb(n, i) * p_symbol**i * (1 - p_symbol) ** (n - i)
               for i in range(t + 1, n + 1))


def class_of(counts):
    d = np.abs(counts - 8)
    return np.select([d <= 1, d <= 3, d <= 6], [0, 1, 2], 3)


def codeword(rng):
    return rs.encode([int(x) for x in rng.integers(0, 256, K)], block.FIELD, 2 * T)


def soft_decode(y, classes):
    """Vectorized RM decoder with the same tie rules as igp_model.rm.decode."""
    values = WEIGHTS[classes] * (1 - 2 * y.astype(np.int64))
    spectrum = values @ HADAMARD
    magnitude = np.abs(spectrum)
    best = np.argmax(magnitude, axis=1)
    sign = spectrum[np.arange(len(best)), best] < 0
    ordered = np.sort(magnitude, axis=1)
    margin = ordered[:, -1] - ordered[:, -2]
    return (best << 1) | sign, margin, values


def measure(error, symbols, seed):
    """Enroll and reconstruct model devices until symbols RM symbols are decoded."""
    devices = math.ceil(symbols / N)
    rng = np.random.default_rng([0x4E11, seed])
    decoded = []
    expected = []
    margins = []
    health_failures = 0
    checked = 0
    for device in range(devices):
        p = sram.make_device(seed * 100000 + device, error=error)
        bits = sram.sample_bits(p, 17, seed * 100000 + device)
        for row in bits:
            health_failures += not block.health(sram.bits_to_words(row))[0]

        # Enroll with majority, tie bits and classes
        counts = bits[:16].sum(axis=0)
        ties = rng.integers(0, 2, CELLS)
        response = np.where(counts > 8, 1, np.where(counts < 8, 0, ties))
        classes = class_of(counts)
        c = codeword(rng)
        offsets = response ^ RM_TABLE[c].reshape(-1)

        # Reconstruct on the masked word y = r' ^ h ^ RM(c_m)
        c_m = codeword(rng)
        y = bits[16] ^ offsets ^ RM_TABLE[c_m].reshape(-1)
        y = y.reshape(N, SYMBOL_BITS)
        cls = classes.reshape(N, SYMBOL_BITS)
        symbol, margin, _ = soft_decode(y, cls)

        # Cross-check the first device against the scalar decoder
        if device == 0:
            for j in range(N):
                reference = rm.decode(list(y[j]), list(cls[j]))
                assert reference[:2] == (int(symbol[j]), int(margin[j])), f"symbol {j}"
                checked += 1
        decoded.append(symbol)
        expected.append(np.array(c) ^ np.array(c_m))
        margins.append(margin)

    decoded = np.concatenate(decoded)[:symbols]
    expected = np.concatenate(expected)[:symbols]
    margins = np.concatenate(margins)[:symbols]
    errors = int(np.count_nonzero(decoded != expected))
    return {
        "error": error,
        "spread": sram.spread_for_error(error),
        "devices": devices,
        "symbols": symbols,
        "errors": errors,
        "rate": errors / symbols,
        "bound": errors == 0,
        "p_symbol": errors / symbols if errors else 3.0 / symbols,
        "min_margin": int(margins.min()),
        "health_failures": health_failures,
        "readouts": devices * 17,
        "checked": checked,
    }


def poisson_upper(k, confidence=0.95):
    """One-sided upper confidence limit of a Poisson mean after k events."""
    def cdf(mu):
        if mu == 0:
            return 1.0
        return sum(math.exp(i * math.log(mu) - mu - math.lgamma(i + 1)) for i in range(k + 1))
    low, high = 0.0, k + 10.0 * math.sqrt(k + 1) + 10.0
    for _ in range(100):
        middle = (low + high) / 2
        low, high = (middle, high) if cdf(middle) > 1 - confidence else (low, middle)
    return high


def ro_counts(f, sigma, length, measurements, rng):
    """Counts of every oscillator in each measurement, with true Gaussian noise.

    f and sigma are in counts per clock cycle. The phase dither and the clamp
    are those of the testbench array model.
    """
    noise = rng.normal(0.0, sigma, (measurements, len(f)))
    phase = rng.random((measurements, len(f)))
    counts = np.floor((f + noise) * length + phase)
    return np.clip(counts, 0, ro.COUNT_MAX).astype(np.int64)


def ro_classes(sums, gate, thresholds):
    """The exact class rule on integer sums, elementwise."""
    scaled = np.abs(sums) << ro.FRAC_BITS
    classes = sum((scaled >= (t << gate)).astype(np.int64) for t in thresholds)
    return np.where(sums == 0, 0, classes)


def ro_measure(sigma_noise, gate, thresholds, symbols, seed, class0_max=ro.DEFAULTS["class0_max"]):
    """Enroll and reconstruct RO model devices until symbols RM symbols are decoded."""
    devices = math.ceil(symbols / N)
    rng = np.random.default_rng([0x0A0E, seed])
    length = ro.gate_length(gate)
    sigma = sigma_noise / ro.CLOCK_MHZ
    config = dict(ro.DEFAULTS, gate=gate, t1=thresholds[0], t2=thresholds[1], t3=thresholds[2])
    decoded, expected, margins = [], [], []
    class0 = []
    bit_errors = 0
    ties = 0
    window = 0
    word_failures = 0
    checked = 0
    for device in range(devices):
        f = ro.make_device(seed * 100000 + device) / 2.0**ro.FIXED_BITS

        # Enroll: sums over 16 measurements, majority with random tie bits, classes
        counts = ro_counts(f, sigma, length, 16, rng)
        a, b = counts[:, 0::2], counts[:, 1::2]
        sums = (a - b).sum(axis=0)
        tie_bits = rng.integers(0, 2, CELLS)
        response = np.where(sums > 0, 1, np.where(sums < 0, 0, tie_bits))
        classes = ro_classes(sums, gate, thresholds)
        class0.append(int(np.count_nonzero(classes == 0)))
        ties += int(np.count_nonzero(sums == 0))
        window += health.window_failures(counts, gate, config["window_min"], config["window_max"])

        # Reconstruct: one measurement, bit = a > b
        recon = ro_counts(f, sigma, length, 1, rng)[0]
        noisy = (recon[0::2] > recon[1::2]).astype(np.int64)
        bit_errors += int(np.count_nonzero(noisy != response))
        window += health.window_failures(recon, gate, config["window_min"], config["window_max"])
        word_failures += not health.health(sram.bits_to_words(noisy))[0]

        # Cross-check the first device against the integer front end of the model
        if device == 0:
            per_group = counts.reshape(16, ro.GROUPS, ro.GROUP_OSCILLATORS).transpose(1, 0, 2)
            tie_words = sram.bits_to_words(tie_bits)
            front = ro.enroll_front_end(per_group, tie_words, config)
            assert front["words"] == sram.bits_to_words(response), "majority words"
            assert front["classes"] == [int(c) for c in classes], "classes"
            groups = recon.reshape(ro.GROUPS, ro.GROUP_OSCILLATORS)
            assert ro.reconstruct_words(groups) == sram.bits_to_words(noisy), "compare words"
            checked += 1

        # Bind a random codeword and decode the masked word
        c = codeword(rng)
        offsets = response ^ RM_TABLE[c].reshape(-1)
        c_m = codeword(rng)
        y = (noisy ^ offsets ^ RM_TABLE[c_m].reshape(-1)).reshape(N, SYMBOL_BITS)
        cls = classes.reshape(N, SYMBOL_BITS)
        symbol, margin, _ = soft_decode(y, cls)
        if device == 0:
            for j in range(N):
                reference = rm.decode(list(y[j]), list(cls[j]))
                assert reference[:2] == (int(symbol[j]), int(margin[j])), f"symbol {j}"
            checked += 1
        decoded.append(symbol)
        expected.append(np.array(c) ^ np.array(c_m))
        margins.append(margin)

    decoded = np.concatenate(decoded)[:symbols]
    expected = np.concatenate(expected)[:symbols]
    margins = np.concatenate(margins)[:symbols]
    errors = int(np.count_nonzero(decoded != expected))
    return {
        "sigma_noise": sigma_noise,
        "lambda": sigma_noise / ro.SIGMA_PV_MHZ,
        "gate": gate,
        "thresholds": tuple(thresholds),
        "devices": devices,
        "symbols": symbols,
        "errors": errors,
        "rate": errors / symbols,
        "bound": errors == 0,
        "p_symbol": errors / symbols if errors else 3.0 / symbols,
        "min_margin": int(margins.min()),
        "bit_error": bit_errors / (devices * CELLS),
        "ties": ties / (devices * CELLS),
        "class0_mean": float(np.mean(class0)),
        "class0_max": max(class0),
        "class0_failures": sum(n > class0_max for n in class0),
        "window": window,
        "word_failures": word_failures,
        "checked": checked,
    }


def ro_report(result):
    print(f"RO lambda {result['lambda']:.4f} (sigma_NOISE {result['sigma_noise']} MHz), "
          f"e = {result['gate']}, thresholds {result['thresholds']}, "
          f"{result['devices']} devices, {result['symbols']} symbols")
    print(f"  reconstruct bit error {result['bit_error']:.4g}, enroll ties {result['ties']:.3g}")
    print(f"  RM symbol errors {result['errors']}, rate {result['rate']:.3g}, "
          f"smallest margin {result['min_margin']}")
    if result["bound"]:
        print(f"  no symbol error seen, 95% upper bound p_s <= 3/{result['symbols']} "
              f"= {result['p_symbol']:.3g}")
    p_err = block_error(result["p_symbol"])
    print(f"  P_err = {p_err:.3g} with p_s = {result['p_symbol']:.3g}")

    # Take the upper bound of p_s also when errors were seen, so the figure never falls
    upper = poisson_upper(result["errors"]) / result["symbols"]
    bound = block_error(upper)
    if not result["bound"]:
        print(f"  P_err = {bound:.3g} with the 95% upper bound p_s <= {upper:.3g}")
    print(f"  class-0 bits per enroll: mean {result['class0_mean']:.1f}, largest "
          f"{result['class0_max']}, {result['class0_failures']} of {result['devices']} enrolls "
          f"above the limit")
    print(f"  counts outside the window {result['window']}, reconstructs failing the word "
          f"tests {result['word_failures']}")
    return p_err


def normal_tail(z):
    return 0.5 * math.erfc(z / math.sqrt(2.0))


def health_false_alarm(hw_min=2516, hw_max=3116, stuck_max=1, words=176):
    """False-alarm rate of one readout of an unbiased array."""
    mean = CELLS * 0.5
    sigma = math.sqrt(CELLS * 0.25)
    bias = normal_tail((mean - (hw_min - 0.5)) / sigma) + normal_tail((hw_max + 0.5 - mean) / sigma)

    # Each word is stuck with 2^-32 per condition, two stuck words need 64 fixed bits
    per_word = 3 * 2.0**-32
    expected = (words - 1) * per_word + 2 * 2.0**-32
    pairs = math.comb(words, stuck_max + 1)
    stuck = pairs * 3 ** (stuck_max + 1) * 2.0 ** (-32 * (stuck_max + 1))
    return {"mean": mean, "sigma": sigma, "bias": bias, "expected_stuck": expected,
            "stuck": stuck, "total": bias + stuck}


def report(result):
    print(f"mean p_b {result['error']:.2f}: s = {result['spread']:.4f}, "
          f"{result['devices']} devices, {result['symbols']} symbols")
    print(f"  RM symbol errors {result['errors']}, rate {result['rate']:.3g}, "
          f"smallest margin {result['min_margin']}")
    if result["bound"]:
        print(f"  no symbol error seen, 95% upper bound p_s <= 3/{result['symbols']} "
              f"= {result['p_symbol']:.3g}")
    p_err = block_error(result["p_symbol"])
    print(f"  P_err = {p_err:.3g} with p_s = {result['p_symbol']:.3g}")
    print(f"  health failures {result['health_failures']} of {result['readouts']} readouts")
    return p_err


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--symbols", type=int, default=20000)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()

    print("reliability: measuring at mean p_b 0.15")
    main_result = measure(0.15, args.symbols, args.seed)
    p_err = report(main_result)
    print("reliability: measuring at mean p_b 0.22")
    report(measure(0.22, args.symbols, args.seed))

    reset = (ro.DEFAULTS["t1"], ro.DEFAULTS["t2"], ro.DEFAULTS["t3"])
    print("reliability: measuring the RO array at lambda 0.0378, e = 12")
    ro_result = ro_measure(ro.SIGMA_NOISE_MHZ, 12, reset, args.symbols, args.seed)
    ro_err = ro_report(ro_result)
    print("reliability: measuring the RO array at lambda 0.0378, e = 10")
    ro_report(ro_measure(ro.SIGMA_NOISE_MHZ, 10, reset, args.symbols, args.seed))
    print("reliability: measuring the RO array at lambda 0.8273, e = 12, reset thresholds")
    ro_report(ro_measure(ro.STRESSED_SIGMA_NOISE_MHZ, 12, reset, args.symbols, args.seed))
    stressed = ro.thresholds_for(ro.STRESSED_SIGMA_NOISE_MHZ)
    print("reliability: measuring the RO array at lambda 0.8273, e = 12, thresholds "
          "recomputed for its noise")
    ro_report(ro_measure(ro.STRESSED_SIGMA_NOISE_MHZ, 12, stressed, args.symbols, args.seed))

    alarm = health_false_alarm()
    print(f"health: ones {alarm['mean']:.0f} +- {alarm['sigma']:.2f}, "
          f"bias false alarm {alarm['bias']:.3g}")
    print(f"health: {alarm['expected_stuck']:.3g} stuck words per readout, "
          f"stuck false alarm <= {alarm['stuck']:.3g}")
    print(f"health: false alarm per readout {alarm['total']:.3g}")

    failed = False
    if p_err > TARGET:
        print(f"FAIL: P_err {p_err:.3g} above {TARGET:g} at mean p_b 0.15")
        failed = True
    if alarm["total"] > TARGET:
        print(f"FAIL: health false alarm {alarm['total']:.3g} above {TARGET:g}")
        failed = True
    if ro_err > TARGET:
        print(f"FAIL: RO P_err {ro_err:.3g} above {TARGET:g} at lambda 0.0378")
        failed = True
    if ro_result["class0_failures"] or ro_result["window"] or ro_result["word_failures"]:
        print("FAIL: RO health tests failed on good model devices at lambda 0.0378")
        failed = True
    if main_result["checked"] == 0 or ro_result["checked"] != 2:
        print("FAIL: vectorized decoder or RO front end was not cross-checked")
        failed = True
    if not failed:
        print(f"PASS: P_err {p_err:.3g} <= {TARGET:g} at mean p_b 0.15, "
              f"RO P_err {ro_err:.3g} <= {TARGET:g} at lambda 0.0378")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
