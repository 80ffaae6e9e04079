#!/usr/bin/env python3
"""Reference multipath estimate from a run's dump and shape records."""

import argparse
import glob
import os
import struct
import sys

import numpy as np
from scipy.optimize import least_squares

SAMPLE_RATE = 38.4e6
CODE_LENGTH = 1023

# Requirement of the target run, in chips
REFLECTION_LIMIT = 0.05
DIRECT_LIMIT = 0.02

DUMP_TYPE = 0x01
SHAPE_TYPE = 0x03
SHAPE_FLAG = 1 << 1
PARTIAL_FLAG = 1 << 3
FIRST_FLAG = 1 << 6
SAT_FLAG = 1 << 4
PHASE_LOCK = 1 << 0


def ca_code(prn):
    """C/A chips (+1 for bit 0) from the G1 and G2 registers."""
    taps = {1: (2, 6), 2: (3, 7), 3: (4, 8), 4: (5, 9), 5: (1, 9), 6: (2, 10), 7: (1, 8),
            8: (2, 9), 9: (3, 10), 10: (2, 3), 11: (3, 4), 12: (5, 6), 13: (6, 7),
            14: (7, 8), 15: (8, 9), 16: (9, 10), 17: (1, 4), 18: (2, 5), 19: (3, 6),
            20: (4, 7), 21: (5, 8), 22: (6, 9), 23: (1, 3), 24: (4, 6), 25: (5, 7),
            26: (6, 8), 27: (7, 9), 28: (8, 10), 29: (1, 6), 30: (2, 7), 31: (3, 8),
            32: (4, 9)}[prn]
    g1 = [1] * 10
    g2 = [1] * 10
    chips = []
    for _ in range(CODE_LENGTH):
        bit = g1[9] ^ g2[taps[0] - 1] ^ g2[taps[1] - 1]
        chips.append(1.0 - 2.0 * bit)
        g1 = [g1[2] ^ g1[9]] + g1[:9]
        g2 = [g2[1] ^ g2[2] ^ g2[5] ^ g2[7] ^ g2[8] ^ g2[9]] + g2[:9]
    return np.array(chips)


class Shape:
    """Correlation of rectangular chips against the code, at any offset in chips.

    The correlators sum whole 1 ms epochs at 37.5 samples a chip, and the
    sample grid slides across the chips with the code Doppler, so the mean of
    an interval is the continuous correlation: straight lines between the
    code's correlation at whole-chip lags. The 2-bit quantizer and the carrier
    table only scale it at these signal levels, and the fit's complex gains
    take that up."""

    def __init__(self, prn):
        chips = ca_code(prn)
        lags = np.arange(-4, 5)
        self.lags = lags
        self.values = np.array([np.dot(chips, np.roll(chips, -lag)) for lag in lags]) / CODE_LENGTH

    def __call__(self, x):
        return np.interp(x, self.lags, self.values)


def signed24(data, offset):
    value = data[offset] | (data[offset + 1] << 8) | (data[offset + 2] << 16)
    return value - (1 << 24) if value & 0x800000 else value


def sums(data, count):
    values = [signed24(data, 16 + 3 * k) for k in range(2 * count)]
    return np.array(values[0::2]) + 1j * np.array(values[1::2])


def read_pairs(path):
    """Dump records with their shape records, as dictionaries in ring order."""
    raw = open(path, "rb").read()
    if len(raw) % 64:
        raise ValueError("%s: %d bytes is not a whole number of records" % (path, len(raw)))
    records = [raw[k:k + 64] for k in range(0, len(raw), 64)]
    pairs = []
    index = 0
    while index < len(records):
        record = records[index]
        if record[0] != DUMP_TYPE:
            raise ValueError("%s: record %d of type %d where a dump record was due"
                             % (path, index, record[0]))
        dump = {
            "channel": record[1] & 0x7F,
            "flags": record[2],
            "sync_flags": record[3],
            "seq": struct.unpack_from("<I", record, 4)[0],
            "boundary": struct.unpack_from("<Q", record, 8)[0],
            "sums": sums(record, 6),
            "lock": struct.unpack_from("<H", record, 62)[0],
            "shape": None,
        }
        index += 1
        if dump["sync_flags"] & SHAPE_FLAG:
            if index >= len(records) or records[index][0] != SHAPE_TYPE:
                raise ValueError("%s: dump record SEQ %d has SHAPE but no shape record follows"
                                 % (path, dump["seq"]))
            shape = records[index]
            index += 1
            seq = struct.unpack_from("<I", shape, 4)[0]
            if seq != (dump["seq"] + 1) % (1 << 32) or shape[1] & 0x7F != dump["channel"] \
                    or shape[2] & 0x3 != dump["flags"] & 0x3:
                raise ValueError("%s: shape record SEQ %d does not pair with dump SEQ %d"
                                 % (path, seq, dump["seq"]))
            dump["shape"] = {
                "flags": shape[2],
                "tap_sat": shape[3],
                "first": struct.unpack_from("<b", shape, 8)[0],
                "step": shape[9] & 0x3F,
                "sums": sums(shape, 8),
            }
        pairs.append(dump)
    return pairs


def read_truth(path):
    header = {}
    rows = []
    for line in open(path):
        words = line.split()
        if not words:
            continue
        if words[0] == "#":
            header.update({words[k]: float(words[k + 1]) for k in range(1, len(words) - 1, 2)})
        else:
            rows.append((int(words[0]), float(words[1])))
    return header, dict(rows)


def average_points(pairs, early, very_early, settle_samples):
    """Mean of the thirteen pilot points after the prompt's phase is wiped off.
    Returns offsets (chips), means, their standard errors, the boundaries of
    the intervals used and how many of them were phase locked."""
    offsets = None
    rows = []
    boundaries = []
    locked = 0
    for dump in pairs:
        shape = dump["shape"]
        if dump["boundary"] < settle_samples or shape is None:
            continue
        if dump["flags"] & (FIRST_FLAG | SAT_FLAG) or shape["flags"] & PARTIAL_FLAG or shape["tap_sat"]:
            continue
        taps = [shape["first"] + k * shape["step"] for k in range(8)]
        these = np.array([very_early, early, 0, -early, -very_early] + taps) / 32.0
        if offsets is None:
            offsets = these
        elif not np.array_equal(offsets, these):
            raise ValueError("tap offsets change within the run")
        points = np.concatenate([dump["sums"][:5], shape["sums"]])
        prompt = points[2]
        if prompt == 0:
            continue
        rows.append(points * np.conj(prompt) / abs(prompt))
        boundaries.append(dump["boundary"])
        locked += bool(dump["lock"] & PHASE_LOCK)
    if not rows:
        return None
    rows = np.array(rows)
    mean = rows.mean(axis=0)
    error = rows.std(axis=0, ddof=1) / np.sqrt(len(rows)) if len(rows) > 1 else np.zeros(len(mean))
    return offsets, mean, error, boundaries, locked


def design(shape, offsets, direct, delay):
    return np.stack([shape(offsets - direct), shape(offsets - direct + delay)], axis=1)


def fit(shape, offsets, points):
    """Direct path and one later reflection: returns the direct path's offset
    from the prompt (chips, positive when the prompt lags it), the reflection's
    delay, its amplitude and phase relative to the direct path, the rms
    residual relative to the direct path's gain, and that gain. The gains are linear, so the search runs over the two delays
    and solves the gains by least squares at each."""

    def gains(direct, delay):
        matrix = design(shape, offsets, direct, delay)
        solution, _, _, _ = np.linalg.lstsq(matrix, points, rcond=None)
        return solution, points - matrix @ solution

    # Coarse search with the normal equations of every grid point at once
    direct_grid, delay_grid = np.meshgrid(np.arange(-0.4, 0.4001, 0.005), np.arange(0.02, 1.5001, 0.01),
                                          indexing="ij")
    first = shape(offsets[None, None, :] - direct_grid[..., None])
    second = shape(offsets[None, None, :] - direct_grid[..., None] + delay_grid[..., None])
    g11 = (first * first).sum(-1)
    g12 = (first * second).sum(-1)
    g22 = (second * second).sum(-1)
    b1 = (first * points).sum(-1)
    b2 = (second * points).sum(-1)
    determinant = g11 * g22 - g12 * g12
    valid = determinant > 1e-9 * g11 * g22
    determinant = np.where(valid, determinant, 1.0)
    explained = (g22 * np.abs(b1) ** 2 - 2 * g12 * (np.conj(b1) * b2).real + g11 * np.abs(b2) ** 2) / determinant
    explained = np.where(valid, explained, -np.inf)
    row, column = np.unravel_index(np.argmax(explained), explained.shape)
    best = (None, direct_grid[row, column], delay_grid[row, column])

    def residuals(parameters):
        direct, delay = parameters
        _, residual = gains(direct, delay)
        return np.concatenate([residual.real, residual.imag])

    refined = least_squares(residuals, [best[1], best[2]], bounds=([-0.6, 0.0], [0.6, 2.0]),
                            x_scale=[0.01, 0.01], xtol=1e-10, ftol=1e-12)
    direct, delay = refined.x
    solution, residual = gains(direct, delay)
    ratio = solution[1] / solution[0]
    rms = np.sqrt(np.mean(np.abs(residual) ** 2)) / abs(solution[0])
    return direct, delay, abs(ratio), np.degrees(np.angle(ratio)), rms, abs(solution[0])


def estimate_case(record_path, truth_path, settle):
    header, truth = read_truth(truth_path)
    pairs = read_pairs(record_path)
    shape = Shape(int(header["prn"]))
    settle_samples = int(settle * SAMPLE_RATE)
    averaged = average_points(pairs, int(header["early"]), int(header["very_early"]), settle_samples)
    if averaged is None:
        return header, None
    offsets, mean, error, boundaries, locked = averaged
    missing = [boundary for boundary in boundaries if boundary not in truth]
    if missing:
        raise ValueError("%s: no true code offset for boundary %d" % (truth_path, missing[0]))
    used = [truth[boundary] for boundary in boundaries]
    direct, delay, relative, phase, rms, gain = fit(shape, offsets, mean)
    bias = float(np.mean(used))
    result = {
        "intervals": len(boundaries),
        "locked": locked,
        "direct": direct,
        "bias": bias,
        "direct_error": direct - bias,
        "delay": delay,
        "delay_error": delay - header["delay"],
        "relative": relative,
        "phase": phase,
        "rms": rms,
        "noise": float(np.sqrt(np.mean(np.abs(error) ** 2)) / gain),
    }
    return header, result


def target(folder, settle):
    records = sorted(glob.glob(os.path.join(folder, "case*.rec")),
                     key=lambda path: int(os.path.basename(path)[4:-4]))
    if not records:
        print("FAIL no case records in %s" % folder)
        return 1
    print("Direct path offset from the prompt, truth and DLL bias in chips (positive when the "
          "prompt lags the direct path); limits %.2f chip on the reflection's delay and %.2f chip "
          "on the direct path" % (REFLECTION_LIMIT, DIRECT_LIMIT))
    print("%6s %6s | %8s %8s | %8s %8s %8s | %5s %7s | %6s %6s | %6s %6s %s"
          % ("delay", "phase", "fit", "error", "direct", "DLL", "error", "amp", "phase",
             "used", "locked", "resid", "noise", "result"))
    misses = 0
    for path in records:
        truth_path = path[:-4] + ".truth"
        try:
            header, result = estimate_case(path, truth_path, settle)
        except (OSError, ValueError, KeyError) as error:
            print("FAIL %s: %s" % (path, error))
            misses += 1
            continue
        if result is None:
            print("FAIL %s: no dump with a shape record after %.1f s" % (path, settle))
            misses += 1
            continue
        ok = abs(result["delay_error"]) <= REFLECTION_LIMIT and abs(result["direct_error"]) <= DIRECT_LIMIT
        misses += not ok
        print("%6.2f %6.0f | %8.4f %+8.4f | %8.4f %8.4f %+8.4f | %5.3f %7.1f | %6d %6d | %6.4f %6.4f %s"
              % (header["delay"], header["phase"], result["delay"], result["delay_error"],
                 result["direct"], result["bias"], result["direct_error"], result["relative"],
                 result["phase"], result["intervals"], result["locked"], result["rms"],
                 result["noise"], "pass" if ok else "MISS"))
    print("%d of %d cases within the limits" % (len(records) - misses, len(records)))
    return 1 if misses else 0


def self_test():
    """Fits of synthetic points with the target run's offsets and a noise
    level near its own, and one record pair through the parser."""
    rng = np.random.default_rng(5)
    shape = Shape(11)
    offsets = np.array([16, 8, 0, -8, -16] + [-42 + 12 * k for k in range(8)]) / 32.0
    # Noise of the averaged points, correlated like the replicas themselves
    covariance = np.array([[max(0.0, 1.0 - abs(a - b)) for b in offsets] for a in offsets])
    root = np.linalg.cholesky(covariance + 1e-9 * np.eye(len(offsets)))
    failures = 0
    for delay in (0.25, 0.5, 0.75):
        for phase in (0.0, 90.0, 180.0):
            direct = 0.03
            ratio = 0.5 * np.exp(1j * np.radians(phase))
            points = 1000.0 * (shape(offsets - direct) + ratio * shape(offsets - direct + delay))
            noise = 5.0 * (root @ rng.standard_normal(len(offsets))
                           + 1j * (root @ rng.standard_normal(len(offsets))))
            fitted, fitted_delay, relative, fitted_phase, _, _ = fit(shape, offsets, points + noise)
            ok = abs(fitted_delay - delay) <= REFLECTION_LIMIT / 2 and abs(fitted - direct) <= DIRECT_LIMIT / 2
            if os.environ.get("CSL_VERBOSE"):
                print("synthetic delay %.2f phase %3.0f: delay error %+.4f, direct error %+.4f"
                      % (delay, phase, fitted_delay - delay, fitted - direct))
            if not ok:
                failures += 1
                print("FAIL synthetic delay %.2f phase %.0f: fitted delay %.4f, direct %.4f, "
                      "amplitude %.3f, phase %.1f" % (delay, phase, fitted_delay, fitted, relative,
                                                      fitted_phase))

    # A dump with SHAPE and its shape record
    dump = bytearray(64)
    dump[0], dump[1], dump[2], dump[3] = DUMP_TYPE, 5, 0x01, SHAPE_FLAG
    struct.pack_into("<IQ", dump, 4, 41, 123456)
    shape_record = bytearray(64)
    shape_record[0], shape_record[1], shape_record[2] = SHAPE_TYPE, 5, 0x01
    struct.pack_into("<Ib", shape_record, 4, 42, -42)
    shape_record[9] = 12
    for k in range(16):
        value = (-1000 * k - 7) & 0xFFFFFF
        shape_record[16 + 3 * k:19 + 3 * k] = value.to_bytes(3, "little")
    path = os.path.join(os.environ.get("TMPDIR", "/tmp"), "csl_multipath_%d.rec" % os.getpid())
    with open(path, "wb") as handle:
        handle.write(bytes(dump) + bytes(shape_record))
    try:
        pairs = read_pairs(path)
    finally:
        os.remove(path)
    taps = pairs[0]["shape"]
    if len(pairs) != 1 or taps["first"] != -42 or taps["step"] != 12 \
            or taps["sums"][7] != -14007 - 15007j:
        failures += 1
        print("FAIL record parser")
    print("estimator self-test: %s" % ("FAIL" if failures else "pass"))
    return 1 if failures else 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("folder", nargs="?", help="folder of the run's case records")
    parser.add_argument("--settle", type=float, default=0.4,
                        help="seconds left out at the start while the DLL settles")
    parser.add_argument("--self-test", action="store_true")
    args = parser.parse_args()
    if args.self_test:
        return self_test()
    if not args.folder:
        parser.error("a folder or --self-test is needed")
    return target(args.folder, args.settle)


if __name__ == "__main__":
    sys.exit(main())
