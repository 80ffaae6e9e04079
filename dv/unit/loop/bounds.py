#!/usr/bin/env python3
"""Loop gains, poles, noise bandwidth and the thermal phase-noise bound of a run."""

import argparse
import math
import sys

import numpy as np
from scipy import integrate, signal, stats

FS = 38.4e6
MANTISSA_LIMIT = 1024


def gain_word(value):
    """Coefficient word (mantissa 9:0, shift 15:10) with the smallest shift that fits."""
    if value <= 0:
        return 0
    for shift in range(64):
        mantissa = round(value * 2.0 ** (48 - shift))
        if mantissa < MANTISSA_LIMIT:
            return (shift << 10) | mantissa
    raise ValueError("gain %g does not fit a coefficient word" % value)


def gain_value(word):
    return (word & 0x3FF) * 2.0 ** ((word >> 10) - 48)


def design(bandwidth, interval, order):
    if order == 3:
        w0 = bandwidth / 0.7845
        return {"kp": gain_word(2.4 * w0 / FS),
                "kf": gain_word(1.1 * w0 ** 2 * interval / FS),
                "ka": gain_word(w0 ** 3 * interval ** 2 / FS)}
    w0 = bandwidth / 0.53
    return {"kp": gain_word(1.414 * w0 / FS), "kf": gain_word(w0 ** 2 * interval / FS), "ka": 0}


def loop_polynomials(args):
    """Numerator and denominator of C(z)P(z) in powers of z^-1."""
    samples = args.samples
    delay = args.delay
    alpha = (samples - delay) ** 2 / (2.0 * samples ** 2)
    gamma = delay ** 2 / (2.0 * samples ** 2)
    beta = 1.0 - alpha - gamma
    fll = 1.0 if args.fll else 0.0
    third = 1.0 if args.third else 0.0
    k0 = gain_value(args.kp) + fll * gain_value(args.kff)
    k1 = gain_value(args.kf) + fll * third * gain_value(args.kfa)
    k2 = third * gain_value(args.ka)
    one = np.array([1.0, -1.0])
    # C(z) = (k0 (1 - w)^2 + k1 (1 - w) + k2) / (1 - w)^2 with w = z^-1
    c_num = k0 * np.convolve(one, one) + np.pad(k1 * one, (0, 1)) + np.array([k2, 0.0, 0.0])
    c_den = np.convolve(one, one)
    p_num = samples * np.array([0.0, alpha, beta, gamma])
    p_den = one
    return np.convolve(c_num, p_num), np.convolve(c_den, p_den)


def analyse(args):
    num, den = loop_polynomials(args)
    size = max(len(num), len(den))
    num = np.pad(num, (0, size - len(num)))
    den = np.pad(den, (0, size - len(den)))
    closed_den = den + num
    # Poles: roots in z of sum a_k z^-k, i.e. of the coefficients read as z^(n-k)
    poles = np.roots(closed_den)
    poles = poles[np.abs(poles) > 1e-12]
    interval = args.samples / FS

    def magnitude_squared(f):
        w = np.exp(-2j * math.pi * f)
        powers = w ** np.arange(size)
        h = np.dot(num, powers) / np.dot(closed_den, powers)
        return abs(h) ** 2

    area, _ = integrate.quad(magnitude_squared, 0.0, 0.5, limit=400)
    bn = area / interval
    print("bn_hz=%.6f" % bn)
    for index, pole in enumerate(sorted(poles, key=lambda p: -abs(p))):
        print("pole%d=%.9f,%.9f,%.9f" % (index, pole.real, pole.imag, abs(pole)))
    print("stable=%d" % int(np.all(np.abs(poles) < 1.0)))

    if args.cn0 is not None:
        q_eff = 1.0 if args.no_losses else quantization_efficiency(args.scale, args.sigma, args.threshold,
                                                                    args.mid_rise)
        r_eff = 1.0 if args.no_losses else replica_efficiency()
        cn0 = 10.0 ** (args.cn0 / 10.0)
        cn0_eff = cn0 * q_eff * r_eff
        variance = bn / cn0_eff
        if args.costas:
            variance *= 1.0 + 1.0 / (2.0 * interval * cn0_eff)
        sigma = math.sqrt(variance)
        print("quantization_loss_db=%.4f" % (-10 * math.log10(q_eff)))
        print("replica_loss_db=%.4f" % (-10 * math.log10(r_eff)))
        print("cn0_eff_dbhz=%.4f" % (10 * math.log10(cn0_eff)))
        print("sigma_deg=%.6f" % math.degrees(sigma))

    if args.step:
        error = signal.lfilter(den, closed_den, np.ones(args.step))
        for k, value in enumerate(error):
            print("step%d=%.9f" % (k, value))


def quantization_efficiency(scale, sigma, threshold, mid_rise=False):
    """Correlation SNR kept by the 4-bit front end and the 2-bit requantizer."""
    levels = np.arange(-8, 8)
    if mid_rise:
        # Code c covers [c, c + 1) and DC removal takes out the mean of -1/2 LSB
        lower = levels / scale
        upper = (levels + 1.0) / scale
    else:
        lower = (levels - 0.5) / scale
        upper = (levels + 0.5) / scale
    lower[0] = -np.inf
    upper[-1] = np.inf
    probability = stats.norm.cdf(upper, scale=sigma) - stats.norm.cdf(lower, scale=sigma)
    # E[x; bin] for x ~ N(0, sigma^2)
    partial = sigma ** 2 * (stats.norm.pdf(lower, scale=sigma) - stats.norm.pdf(upper, scale=sigma))
    conditioned = 256.0 * levels + (128.0 if mid_rise else 0.0)
    value = np.where(conditioned < 0, -1.0, 1.0) * np.where(np.abs(conditioned) >= threshold, 3.0, 1.0)
    cross = np.sum(value * partial)
    power = np.sum(value ** 2 * probability)
    return cross ** 2 / (sigma ** 2 * power)


def replica_efficiency():
    """Correlation kept by the 32-phase, 4-bit carrier replica."""
    index = np.arange(32)
    cos_table = np.round(7 * np.cos(2 * np.pi * (index + 0.5) / 32))
    sin_table = np.round(7 * np.sin(2 * np.pi * (index + 0.5) / 32))
    phases = (np.arange(32 * 1024) + 0.5) / (32 * 1024)
    table = phases * 32
    replica = cos_table[table.astype(int)] + 1j * sin_table[table.astype(int)]
    gain = np.mean(replica * np.exp(-2j * np.pi * phases))
    return abs(gain) ** 2 / np.mean(np.abs(replica) ** 2)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    sub = parser.add_subparsers(dest="command", required=True)
    d = sub.add_parser("design", help="coefficient words of a PLL")
    d.add_argument("--bn", type=float, required=True)
    d.add_argument("--interval", type=float, required=True)
    d.add_argument("--order", type=int, choices=(2, 3), default=3)
    a = sub.add_parser("analyse", help="poles, noise bandwidth and bound of a loop")
    for name in ("kp", "kf", "ka", "kff", "kfa"):
        a.add_argument("--" + name, type=lambda text: int(text, 0), default=0)
    a.add_argument("--third", action="store_true")
    a.add_argument("--fll", action="store_true")
    a.add_argument("--samples", type=float, required=True, help="interval length N in samples")
    a.add_argument("--delay", type=float, required=True, help="update delay D in samples")
    a.add_argument("--cn0", type=float, help="C/N0 of the signal in dB-Hz")
    a.add_argument("--scale", type=float, default=2.0, help="front-end gain per noise sigma")
    a.add_argument("--sigma", type=float, default=1.0)
    a.add_argument("--threshold", type=float, default=192.0, help="magnitude threshold, 2^-8 LSB")
    a.add_argument("--mid-rise", action="store_true", help="mid-rise converter with DC removal")
    a.add_argument("--costas", action="store_true", help="data-modulated signal")
    a.add_argument("--no-losses", action="store_true", help="C/N0 already seen by the correlator")
    a.add_argument("--step", type=int, default=0, help="epochs of the unit phase-step response")
    args = parser.parse_args()

    if args.command == "design":
        words = design(args.bn, args.interval, args.order)
        for name in ("kp", "kf", "ka"):
            print("%s=0x%04X" % (name, words[name]))
    else:
        analyse(args)
    return 0


if __name__ == "__main__":
    sys.exit(main())
