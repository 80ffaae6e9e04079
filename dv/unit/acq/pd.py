#!/usr/bin/env python3
"""Expected detection count of the acquisition trials from the search's statistics."""

import argparse
import math
import sys

import numpy as np
from scipy import stats


def detection_probability(cn0_dbhz, coherent_s, noncoherent, loss_db, threshold):
    """Chance that the true cell's noncoherent power passes threshold x the noise mean.

    In units of the noise variance per component, the sum of K squared
    coherent magnitudes is noncentral chi-square with 2K degrees of freedom,
    noncentrality 2 K (C/N0) T, and a noise-only mean of 2K.
    """
    snr = 10.0 ** ((cn0_dbhz - loss_db) / 10.0) * coherent_s
    noncentrality = 2.0 * noncoherent * snr
    degrees = 2 * noncoherent
    return float(stats.ncx2.sf(threshold * degrees, degrees, noncentrality))


def quantizer_loss_db(levels, thresholds):
    """SNR loss of a symmetric quantizer on a unit Gaussian, for a weak signal.

    levels are the outputs from zero upward and thresholds the inputs where
    each next level begins, so the efficiency is E[x q(x)]^2 / E[q(x)^2].
    """
    edges = [0.0] + list(thresholds) + [math.inf]
    correlation = 0.0
    power = 0.0
    for level, low, high in zip(levels, edges[:-1], edges[1:]):
        correlation += 2.0 * level * (stats.norm.pdf(low) - stats.norm.pdf(high))
        power += 2.0 * level * level * (stats.norm.cdf(high) - stats.norm.cdf(low))
    return -10.0 * math.log10(correlation * correlation / power)


def input_loss_db(sigma_lsb, mid_rise):
    """Loss of the 4-bit input at a noise sigma in LSB, rounded or mid-rise."""
    if mid_rise:
        # Code c stands for c + 1/2 after DC removal, so the levels are symmetric
        levels = [k + 0.5 for k in range(8)]
        thresholds = [k / sigma_lsb for k in range(1, 8)]
    else:
        # Clipped at +-7 on both sides; the extra level at -8 changes the loss
        # by far less than the figure is printed to.
        levels = list(range(8))
        thresholds = [(k + 0.5) / sigma_lsb for k in range(7)]
    return quantizer_loss_db(levels, thresholds)


def count_distribution(probabilities):
    """Distribution of the number of successes of independent trials."""
    distribution = np.array([1.0])
    for probability in probabilities:
        distribution = np.convolve(distribution, [1.0 - probability, probability])
    return distribution


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--cn0", type=float, required=True, help="C/N0 in dB-Hz")
    parser.add_argument("--coherent-ms", type=float, required=True)
    parser.add_argument("--noncoherent", type=int, required=True)
    parser.add_argument("--threshold", type=float, required=True,
                        help="detection ratio of peak to the floor's mean")
    parser.add_argument("--loss-db", type=float, nargs="+", required=True,
                        help="signal loss of each trial in dB")
    parser.add_argument("--requant-sigmas", type=float, default=None,
                        help="4-bit snapshot step in standard deviations of a snapshot sum")
    parser.add_argument("--input-sigma-lsb", type=float, default=None,
                        help="noise sigma per component at the 4-bit input, in LSB")
    parser.add_argument("--mid-rise", action="store_true",
                        help="mid-rise input with its half-LSB offset removed")
    parser.add_argument("--needed", type=int, required=True, help="successes the target asks for")
    parser.add_argument("--measured", type=int, required=True, help="successes seen")
    args = parser.parse_args()

    coherent_s = args.coherent_ms * 1e-3
    common_loss = 0.0
    if args.requant_sigmas is not None:
        requant = quantizer_loss_db([2.0 * m + 1.0 for m in range(8)],
                                    [m * args.requant_sigmas for m in range(1, 8)])
        print("4-bit snapshot loss %.2f dB" % requant)
        common_loss += requant
    if args.input_sigma_lsb is not None:
        quantization = input_loss_db(args.input_sigma_lsb, args.mid_rise)
        print("4-bit input loss %.2f dB" % quantization)
        common_loss += quantization
    probabilities = [detection_probability(args.cn0, coherent_s, args.noncoherent,
                                           loss + common_loss, args.threshold)
                     for loss in args.loss_db]
    distribution = count_distribution(probabilities)
    expected = sum(probabilities)
    trials = len(probabilities)
    at_least = float(distribution[args.needed:].sum()) if args.needed <= trials else 0.0
    if not all(math.isfinite(p) for p in probabilities):
        print("pd.py: detection probability is not finite", file=sys.stderr)
        return 1

    for index, (loss, probability) in enumerate(zip(args.loss_db, probabilities)):
        print("trial %2d  loss %5.2f dB  Pd %.4f" % (index, loss, probability))
    print("expected detections %.2f of %d, measured %d" % (expected, trials, args.measured))
    print("chance of at least %d of %d: %.4f" % (args.needed, trials, at_least))
    return 0


if __name__ == "__main__":
    sys.exit(main())
