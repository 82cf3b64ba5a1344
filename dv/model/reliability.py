#!/usr/bin/env python3
"""Measure the level-1 and level-2 error rates on the SRAM and RO models and bound the key error rate."""

import argparse
import math
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from igp_model import gc, health, rm, ro, sram  # noqa: E402

CODE = gc.CODE
N = CODE.n
T = CODE.nsym // 2
BLOCK_BITS = CODE.block_bits
CELLS = sram.CELLS
TARGET = 1e-9
WEIGHTS = np.array(rm.WEIGHTS)
HADAMARD = np.array([[1 - 2 * rm.parity(u & k) for u in range(BLOCK_BITS)]
                     for k in range(BLOCK_BITS)])


def block_error(p, n=N, t=T):
    """Return sum over i > t of C(n, i) p^i (1 - p)^(n - i)."""
    return sum(math.comb(n, i) * p**i * (1 - p) ** (n - i) for i in range(t + 1, n + 1))


def poisson_upper(k, confidence=0.95):
    """One-sided upper confidence limit of a Poisson mean after k events."""
    if k == 0:
        return 3.0

    def cdf(mu):
        return sum(math.exp(i * math.log(mu) - mu - math.lgamma(i + 1)) for i in range(k + 1))
    low, high = 0.0, k + 10.0 * math.sqrt(k + 1) + 10.0
    for _ in range(100):
        middle = (low + high) / 2
        low, high = (middle, high) if cdf(middle) > 1 - confidence else (low, middle)
    return high


def class_of(counts):
    d = np.abs(counts - 8)
    return np.select([d <= 1, d <= 3, d <= 6], [0, 1, 2], 3)


def random_codeword(rng):
    return CODE.encode([int(w) for w in rng.integers(0, 1 << 32, CODE.message_words)])


def rm_table(symbols):
    return np.array(CODE.to_bits(symbols), dtype=np.uint8)


class Tally:
    """Level-1 and level-2 errors of the blocks and whole words of one operating point."""

    def __init__(self, blocks):
        self.blocks = blocks
        self.index_wrong, self.sign_wrong = [], []
        self.margins, self.reliabilities = [], []
        self.words = 0
        self.word_errors = 0
        self.checked = 0

    def add(self, y, classes, c, c_m, check=False):
        """Decide every block of one masked word and decode the word with the model."""
        expected = [x ^ z for x, z in zip(c, c_m)]
        a, s = gc.unpack(expected)
        blocks_y = y.reshape(N, BLOCK_BITS)
        blocks_cls = classes.reshape(N, BLOCK_BITS)

        # Level 1: largest |F(u)|, smallest u on ties, margin to the runner-up
        spectrum = (WEIGHTS[blocks_cls] * (1 - 2 * blocks_y.astype(np.int64))) @ HADAMARD
        magnitude = np.abs(spectrum)
        index = np.argmax(magnitude, axis=1)
        ordered = np.sort(magnitude, axis=1)
        margin = ordered[:, -1] - ordered[:, -2]

        # Level 2: the sign of F at the true index
        correlation = spectrum[np.arange(N), a]
        received = (correlation < 0).astype(np.int64)

        self.index_wrong.append(index != np.array(a))
        self.sign_wrong.append(received != np.array(s))
        self.margins.append(margin)
        self.reliabilities.append(np.abs(correlation))

        # Cross-check the vectorized decisions against the model's block decoder
        if check:
            for b in range(N):
                bits = [int(v) for v in blocks_y[b]]
                cls = [int(v) for v in blocks_cls[b]]
                assert rm.decode(bits, cls)[:2] == (int(index[b]), int(margin[b])), f"block {b}"
                assert rm.correlate(bits, cls, a[b]) == int(correlation[b]), f"block {b}"
            self.checked += 1

        # The whole two-level decoder on the same word
        result = CODE.decode([int(v) for v in y], [int(v) for v in classes])
        self.words += 1
        self.word_errors += result["decoded"] != expected

    def result(self):
        index_wrong = np.concatenate(self.index_wrong)[:self.blocks]
        sign_wrong = np.concatenate(self.sign_wrong)[:self.blocks]
        margins = np.concatenate(self.margins)[:self.blocks]
        reliabilities = np.concatenate(self.reliabilities)[:self.blocks]
        out = {"blocks": len(index_wrong), "words": self.words, "word_errors": self.word_errors,
               "checked": self.checked, "min_margin": int(margins.min()),
               "min_reliability": int(reliabilities.min())}
        total = 0.0
        for level, wrong in (("1", index_wrong), ("2", sign_wrong)):
            errors = int(np.count_nonzero(wrong))
            upper = poisson_upper(errors) / len(wrong)
            out["errors" + level] = errors
            out["rate" + level] = errors / len(wrong)
            out["p" + level] = upper
            out["P" + level] = block_error(upper)
            total += out["P" + level]
        out["P_err"] = total
        return out


def measure(error, blocks, seed):
    """Enroll and reconstruct SRAM model devices until the given number of blocks is decided."""
    devices = math.ceil(blocks / N)
    rng = np.random.default_rng([0x4E11, seed])
    tally = Tally(blocks)
    health_failures = 0
    for device in range(devices):
        p = sram.make_device(seed * 100000 + device, error=error)
        bits = sram.sample_bits(p, 17, seed * 100000 + device)
        for row in bits:
            health_failures += not health.health(sram.bits_to_words(row))[0]

        # Enroll with majority, tie bits and classes
        counts = bits[:16].sum(axis=0)
        ties = rng.integers(0, 2, CELLS)
        response = np.where(counts > 8, 1, np.where(counts < 8, 0, ties))
        classes = class_of(counts)
        c = random_codeword(rng)
        offsets = response ^ rm_table(c)

        # Reconstruct on the masked word y = r' ^ h ^ RM(c_m)
        c_m = random_codeword(rng)
        y = bits[16] ^ offsets ^ rm_table(c_m)
        tally.add(y, classes, c, c_m, check=device == 0)

    out = tally.result()
    out.update(error=error, spread=sram.spread_for_error(error), devices=devices,
               health_failures=health_failures, readouts=17 * devices)
    return out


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


def ro_measure(sigma_noise, gate, thresholds, blocks, seed,
               class0_max=ro.DEFAULTS["class0_max"]):
    """Enroll and reconstruct RO model devices until the given number of blocks is decided."""
    devices = math.ceil(blocks / N)
    rng = np.random.default_rng([0x0A0E, seed])
    length = ro.gate_length(gate)
    sigma = sigma_noise / ro.CLOCK_MHZ
    config = dict(ro.DEFAULTS, gate=gate, t1=thresholds[0], t2=thresholds[1], t3=thresholds[2])
    tally = Tally(blocks)
    class0 = []
    bit_errors = 0
    ties = 0
    window = 0
    word_failures = 0
    front_checked = 0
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
            front_checked += 1

        # Bind a random codeword and decode the masked word
        c = random_codeword(rng)
        c_m = random_codeword(rng)
        offsets = response ^ rm_table(c)
        y = noisy ^ offsets ^ rm_table(c_m)
        tally.add(y, classes, c, c_m, check=device == 0)

    out = tally.result()
    out.update(
        sigma_noise=sigma_noise, lam=sigma_noise / ro.SIGMA_PV_MHZ, gate=gate,
        thresholds=tuple(thresholds), devices=devices,
        bit_error=bit_errors / (devices * CELLS), ties=ties / (devices * CELLS),
        class0_mean=float(np.mean(class0)), class0_max=max(class0),
        class0_failures=sum(n > class0_max for n in class0), window=window,
        word_failures=word_failures, front_checked=front_checked)
    return out


def report_levels(result):
    print(f"  level 1: {result['errors1']} wrong indices in {result['blocks']} blocks, "
          f"smallest margin {result['min_margin']}")
    print(f"  level 2: {result['errors2']} wrong signs at the true index, "
          f"smallest |v| {result['min_reliability']}")
    for level in ("1", "2"):
        bound = "95% bound" if result["errors" + level] == 0 else "95% upper bound"
        print(f"  P_{level} = {result['P' + level]:.3g} with p_{level} <= "
              f"{result['p' + level]:.3g} ({bound})")
    print(f"  P_err = P_1 + P_2 = {result['P_err']:.3g}")
    print(f"  whole words decoded wrong: {result['word_errors']} of {result['words']}")


def report(result):
    print(f"mean p_b {result['error']:.2f}: s = {result['spread']:.4f}, "
          f"{result['devices']} devices")
    report_levels(result)
    print(f"  health failures {result['health_failures']} of {result['readouts']} readouts")
    return result["P_err"]


def ro_report(result):
    print(f"RO lambda {result['lam']:.4f} (sigma_NOISE {result['sigma_noise']} MHz), "
          f"e = {result['gate']}, thresholds {result['thresholds']}, {result['devices']} devices")
    print(f"  reconstruct bit error {result['bit_error']:.4g}, enroll ties {result['ties']:.3g}")
    report_levels(result)
    print(f"  class-0 bits per enroll: mean {result['class0_mean']:.1f}, largest "
          f"{result['class0_max']}, {result['class0_failures']} of {result['devices']} enrolls "
          f"above the limit")
    print(f"  counts outside the window {result['window']}, reconstructs failing the word "
          f"tests {result['word_failures']}")
    return result["P_err"]


def normal_tail(z):
    return 0.5 * math.erfc(z / math.sqrt(2.0))


def health_false_alarm(hw_min=health.HW_MIN, hw_max=health.HW_MAX,
                       stuck_max=health.STUCK_MAX, words=sram.WORDS):
    """False-alarm rate of one readout of an unbiased array."""
    mean = CELLS * 0.5
    sigma = math.sqrt(CELLS * 0.25)
    bias = normal_tail((mean - (hw_min - 0.5)) / sigma) + normal_tail((hw_max + 0.5 - mean) / sigma)
    exact = sum(math.comb(CELLS, i) for i in range(hw_min)) * 2 / 2**CELLS

    # Each word is stuck with 2^-32 per condition, two stuck words need 64 fixed bits
    per_word = 3 * 2.0**-32
    expected = (words - 1) * per_word + 2 * 2.0**-32
    pairs = math.comb(words, stuck_max + 1)
    stuck = pairs * 3 ** (stuck_max + 1) * 2.0 ** (-32 * (stuck_max + 1))
    return {"mean": mean, "sigma": sigma, "limits": (hw_min, hw_max),
            "distance": (hw_max - mean) / sigma, "bias": bias, "exact": exact,
            "expected_stuck": expected, "stuck": stuck, "total": bias + stuck}


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--blocks", type=int, default=20000)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()

    print("reliability: measuring at mean p_b 0.15")
    main_result = measure(0.15, args.blocks, args.seed)
    p_err = report(main_result)
    print("reliability: measuring at mean p_b 0.22")
    report(measure(0.22, args.blocks, args.seed))

    reset = (ro.DEFAULTS["t1"], ro.DEFAULTS["t2"], ro.DEFAULTS["t3"])
    print("reliability: measuring the RO array at lambda 0.0378, e = 12")
    ro_result = ro_measure(ro.SIGMA_NOISE_MHZ, 12, reset, args.blocks, args.seed)
    ro_err = ro_report(ro_result)
    print("reliability: measuring the RO array at lambda 0.0378, e = 10")
    ro_report(ro_measure(ro.SIGMA_NOISE_MHZ, 10, reset, args.blocks, args.seed))
    print("reliability: measuring the RO array at lambda 0.8273, e = 12, reset thresholds")
    ro_report(ro_measure(ro.STRESSED_SIGMA_NOISE_MHZ, 12, reset, args.blocks, args.seed))
    stressed = ro.thresholds_for(ro.STRESSED_SIGMA_NOISE_MHZ)
    print("reliability: measuring the RO array at lambda 0.8273, e = 12, thresholds "
          "recomputed for its noise")
    ro_report(ro_measure(ro.STRESSED_SIGMA_NOISE_MHZ, 12, stressed, args.blocks, args.seed))

    alarm = health_false_alarm()
    print(f"health: ones {alarm['mean']:.0f} +- {alarm['sigma']:.2f}, limits "
          f"{alarm['limits'][0]} to {alarm['limits'][1]} at {alarm['distance']:.2f} sigma")
    print(f"health: bias false alarm {alarm['bias']:.3g} (normal), {alarm['exact']:.3g} (binomial)")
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
    if main_result["checked"] != 1 or ro_result["checked"] != 1 or ro_result["front_checked"] != 1:
        print("FAIL: vectorized decisions or RO front end were not cross-checked")
        failed = True
    if not failed:
        print(f"PASS: P_err {p_err:.3g} <= {TARGET:g} at mean p_b 0.15, "
              f"RO P_err {ro_err:.3g} <= {TARGET:g} at lambda 0.0378")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
