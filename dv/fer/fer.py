#!/usr/bin/env python3
"""Frame-error rates of the C model against a floating-point sum-product decoder."""

import argparse
import ctypes
import math
import multiprocessing
import sys
import time
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))
from spa import LayeredSumProduct  # noqa: E402

CH_AWGN = 0
CH_MISDIRECTED = 4
CFG_STROBE_DELTA = 0
OUT_DELIVERED = 0
OUT_TIMEOUT = 2
ST_CORRECTED = 0
ST_CORRECTED_SINGLE = 1
JF_STATUS = 1
WEIGHT_REGISTERS = (2, 3, 4)
CODE_SLOT = 0
RATE = 32768 / 36864

# channel and register settings under test
STROBE_DELTA = 350
LLR_TABLE = (12, 0, 3, -3, 3, -3, 0, -12)
BUDGET = 20
TARGET_FER = 1e-2
CROSSING_ERRORS = 5
SEED_BASE = 0x4B530000

# targets of the requirements at FER 1e-2
MAX_FIXED_LOSS_DB = 0.25
MIN_GAIN_DB = 2.5
MAX_RATE_DIFFERENCE = 0.01

# Eb/N0 grids in milli-dB around FER 1e-2, placed from a coarse run of 400 to 600 frames a point
GRIDS = {
    "fixed1": range(3975, 4051, 25),
    "float1": range(3875, 3951, 25),
    "fixed2": range(1325, 1401, 25),
    "float2": range(1275, 1351, 25),
    "misdirected": range(3800, 4001, 100),
}

model = None
decoder = None
table_float = None


def load(path):
    lib = ctypes.CDLL(path)
    lib.ks_frame_plane_word.restype = ctypes.c_uint
    lib.ks_code_image_word.restype = ctypes.c_uint
    for name in ("ks_frame_new_data", "ks_frame_read"):
        getattr(lib, name).argtypes = None
    return lib


def pattern_llr(sigma, delta):
    """Exact LLR of each descrambled pattern for levels +1 (bit 0) and -1 (bit 1)."""
    def cdf(x, mean):
        return 0.5 * (1.0 + math.erf((x - mean) / (sigma * math.sqrt(2.0))))

    edges = [-math.inf, -delta, 0.0, delta, math.inf]
    region = []
    for low, high in zip(edges, edges[1:]):
        p0 = (cdf(high, 1.0) if high != math.inf else 1.0) - (cdf(low, 1.0) if low != -math.inf else 0.0)
        p1 = (cdf(high, -1.0) if high != math.inf else 1.0) - (cdf(low, -1.0) if low != -math.inf else 0.0)
        region.append(math.log(p0 / p1))
    strong1, weak1, weak0, strong0 = region
    # patterns 0, 4, 5, 7 as read, and 7, 3, 2, 0 after a key bit of one
    table = np.zeros(8)
    table[0], table[7] = strong0, strong1
    table[4] = table[2] = weak0
    table[5] = table[3] = weak1
    return table


def sigma_of(snr_mdb):
    return math.sqrt(1.0 / (2.0 * RATE * 10.0 ** (snr_mdb / 10000.0)))


def init_worker(lib_path, table, thresholds):
    global model, decoder
    model = load(lib_path)
    for register, value in zip(WEIGHT_REGISTERS, thresholds or ()):
        model.ks_reg_set(register, value)
    if model.ks_code_load_default(CODE_SLOT) != 0:
        raise SystemExit("default code does not build")
    model.ks_channel_set(CFG_STROBE_DELTA, STROBE_DELTA)
    for pattern, value in enumerate(table):
        model.ks_llr_table_set(0, pattern, value)
    image = [model.ks_code_image_word(CODE_SLOT, a) for a in range(0x1000)]
    decoder = LayeredSumProduct(image)


def frame_patterns(handle, replica, n):
    out = np.zeros(n, dtype=np.uint8)
    model.ks_fer_patterns(handle, replica, out.ctypes.data_as(ctypes.c_void_p))
    return out


def codeword_of(handle, n):
    out = np.zeros(n, dtype=np.uint8)
    model.ks_fer_codeword(handle, out.ctypes.data_as(ctypes.c_void_p))
    return out


def run_frame(kind, snr_mdb, seed):
    """One frame of one experiment; returns (frame error, iterations)."""
    handle = model.ks_frame_new_data(CODE_SLOT, ctypes.c_uint(seed))
    model.ks_frame_read(handle, 0, CH_AWGN, snr_mdb, 0, ctypes.c_uint(seed))
    second = CH_MISDIRECTED if kind == "mixed" else CH_AWGN
    model.ks_frame_read(handle, 1, second, snr_mdb, 0, ctypes.c_uint(seed ^ 0x5A5A5A5A))
    try:
        if kind in ("fixed1", "fixed2"):
            both = kind == "fixed2"
            verdict = model.ks_classify(1, 1 if both else 0,
                                        model.ks_frame_zero_count(handle, 0),
                                        model.ks_frame_zero_count(handle, 1),
                                        model.ks_frame_syndrome_weight(handle, 0),
                                        model.ks_frame_syndrome_weight(handle, 1))
            if verdict & 0x20:
                return True, 0
            model.ks_frame_merge(handle, 0, verdict & 3, 0, (verdict >> 2) & 3)
            converged = model.ks_decode(CODE_SLOT, handle, BUDGET)
            ok = converged == 1 and model.ks_dec_bit_errors(handle) == 0
            return not ok, model.ks_dec_iterations(handle)
        if kind in ("float1", "float2"):
            n = decoder.n
            table = pattern_llr(sigma_of(snr_mdb), STROBE_DELTA / 1000.0)
            llr = table[frame_patterns(handle, 0, n)]
            if kind == "float2":
                llr = llr + table[frame_patterns(handle, 1, n)]
            decoded, converged, iterations = decoder.decode(llr, BUDGET)
            ok = converged and np.array_equal(decoded, codeword_of(handle, n))
            return not ok, iterations
        if kind in ("good", "mixed"):
            job = model.ks_job_new(CODE_SLOT, handle, 1, BUDGET)
            model.ks_job_pass(job, OUT_DELIVERED, OUT_DELIVERED if kind == "mixed" else OUT_TIMEOUT)
            status = model.ks_job_field(job, JF_STATUS)
            model.ks_job_free(job)
            return status not in (ST_CORRECTED, ST_CORRECTED_SINGLE), 0
        raise ValueError(kind)
    finally:
        model.ks_frame_free(handle)


def run_block(task):
    kind, snr_mdb, first, count = task
    errors = iterations = 0
    for index in range(first, first + count):
        error, used = run_frame(kind, snr_mdb, SEED_BASE + index)
        errors += error
        iterations += used
    return kind, snr_mdb, errors, count, iterations


class Runner:
    def __init__(self, pool, jobs):
        self.pool = pool
        self.jobs = jobs

    def measure(self, kind, points, frames, start=0):
        """FER at each point over frames start .. frames - 1 of the fixed seed sequence."""
        block = max(1, (frames - start) // (self.jobs * 4))
        tasks = [(kind, snr, first, min(block, frames - first))
                 for snr in points for first in range(start, frames, block)]
        totals = {snr: [0, 0, 0] for snr in points}
        for _, snr, errors, count, iterations in self.pool.imap_unordered(run_block, tasks):
            totals[snr][0] += errors
            totals[snr][1] += count
            totals[snr][2] += iterations
        return {snr: tuple(value) for snr, value in totals.items()}


def bracket(results, target=TARGET_FER):
    """The two neighbouring grid points whose FER lies on either side of the target."""
    points = sorted(results)
    for low, high in zip(points, points[1:]):
        if results[low][0] / results[low][1] >= target > results[high][0] / results[high][1]:
            return low, high
    return None


def crossing(results, target=TARGET_FER):
    """Eb/N0 where log10(FER) crosses the target, interpolated between grid points.

    Where the upper point saw no error the slope of the segment below is extended instead.
    """
    points = sorted(results)
    fer = {p: results[p][0] / results[p][1] for p in points}
    for position, (low, high) in enumerate(zip(points, points[1:])):
        if not fer[low] >= target > fer[high]:
            continue
        if fer[high] > 0:
            a, b, step = math.log10(fer[low]), math.log10(fer[high]), high - low
            return (low + (a - math.log10(target)) / (a - b) * step) / 1000.0, ""
        if position > 0 and fer[points[position - 1]] > fer[low]:
            below = points[position - 1]
            slope = (math.log10(fer[below]) - math.log10(fer[low])) / (low - below)
            estimate = low + (math.log10(fer[low]) - math.log10(target)) / slope
            return min(estimate, high) / 1000.0, f"(extrapolated, below {high / 1000:.2f})"
        return high / 1000.0, "(upper bound)"
    return None, "(target not bracketed)"


def measured_crossing(results, grid):
    """Crossing of one curve in dB, or None and the reason that it was not measured."""
    if results is None:
        return None, "not run"
    missing = [snr for snr in grid if snr not in results or not results[snr][1] > 0]
    if missing:
        return None, "no frames at " + ", ".join(f"{snr / 1000:.3f}" for snr in missing) + " dB"
    value, note = crossing(results)
    if value is None or note or not math.isfinite(value):
        return None, f"no crossing between two points with frame errors {note}".rstrip()
    return value, ""


def rate_difference(comparison, grid):
    """Largest difference in correction rate of good plus misdirected against good alone."""
    if comparison is None:
        return None, "not run"
    good, mixed = comparison
    worst = 0.0
    for snr in grid:
        if any(snr not in side or not side[snr][1] > 0 for side in (good, mixed)):
            return None, f"no frames at {snr / 1000:.3f} dB"
        difference = abs(good[snr][0] / good[snr][1] - mixed[snr][0] / mixed[snr][1])
        if not math.isfinite(difference):
            return None, f"no correction rate at {snr / 1000:.3f} dB"

        # rounded, so that a difference of exactly 1 % is not pushed over by binary fractions
        worst = max(worst, round(difference, 9))
    return worst, ""


def judge(curves, comparison, grids=GRIDS):
    """Each figure against its target, as (passed, line); a figure that was not measured fails."""
    found = {kind: measured_crossing(curves.get(kind), grids[kind])
             for kind in ("fixed1", "float1", "fixed2", "float2")}
    figures = [
        ("fixed point against sum-product, one replica", "fixed1", "float1",
         lambda value: abs(value) <= MAX_FIXED_LOSS_DB, f"within {MAX_FIXED_LOSS_DB} dB"),
        ("fixed point against sum-product, two replicas", "fixed2", "float2",
         lambda value: abs(value) <= MAX_FIXED_LOSS_DB, f"within {MAX_FIXED_LOSS_DB} dB"),
        ("gain of two equal replicas over one", "fixed1", "fixed2",
         lambda value: value >= MIN_GAIN_DB, f"{MIN_GAIN_DB} dB at least"),
    ]
    verdicts = []
    for name, first, second, meets, target in figures:
        unmeasured = [f"{kind} {found[kind][1]}" for kind in (first, second) if found[kind][0] is None]
        if unmeasured:
            verdicts.append((False, f"{name}: not measured, {'; '.join(unmeasured)} (target {target})"))
            continue
        value = found[first][0] - found[second][0]
        verdicts.append((meets(value), f"{name}: {value:+.3f} dB (target {target})"))

    name = "good plus misdirected against good alone, largest difference in correction rate"
    target = f"target within {100 * MAX_RATE_DIFFERENCE:g} %"
    worst, reason = rate_difference(comparison, grids["misdirected"])
    if worst is None:
        verdicts.append((False, f"{name}: not measured, {reason} ({target})"))
    else:
        verdicts.append((worst <= MAX_RATE_DIFFERENCE, f"{name}: {100 * worst:.2f} % ({target})"))
    return verdicts


def syndrome_statistics(snr_points, frames):
    """Mean and standard deviation of syndrome weight and zero count per replica kind."""
    rows = []
    for label, kind, snr in snr_points:
        weights, zeros, differences = [], [], []
        for index in range(frames):
            seed = SEED_BASE + index
            handle = model.ks_frame_new_data(CODE_SLOT, ctypes.c_uint(seed))
            model.ks_frame_read(handle, 0, kind, snr, 0, ctypes.c_uint(seed))
            model.ks_frame_read(handle, 1, kind, snr, 0, ctypes.c_uint(seed ^ 0x5A5A5A5A))
            a = model.ks_frame_syndrome_weight(handle, 0)
            b = model.ks_frame_syndrome_weight(handle, 1)
            weights += [a, b]
            zeros.append(model.ks_frame_zero_count(handle, 0))
            differences.append(abs(a - b))
            model.ks_frame_free(handle)
        rows.append((label, snr, np.mean(weights), np.std(weights), np.mean(zeros), np.std(zeros),
                     np.mean(differences), np.percentile(differences, 99)))
    return rows


def compare_misdirected(runner, frames, log):
    """Good replica alone against good plus misdirected, on the same frames."""
    points = list(GRIDS["misdirected"])
    good = runner.measure("good", points, frames)
    mixed = runner.measure("mixed", points, frames)
    log("  good alone against good plus misdirected: Eb/N0 dB, frames, corrected alone, corrected mixed")
    for snr in points:
        rate_good = 1 - good[snr][0] / good[snr][1]
        rate_mixed = 1 - mixed[snr][0] / mixed[snr][1]
        log(f"    {snr / 1000:6.3f} {good[snr][1]:6d} {rate_good:8.4f} {rate_mixed:8.4f}")
    return good, mixed


def fer_table(kind, results, log):
    log(f"  {kind}: Eb/N0 dB, frames, frame errors, FER, mean iterations")
    for snr in sorted(results):
        errors, count, iterations = results[snr]
        log(f"    {snr / 1000:6.3f} {count:6d} {errors:6d} {errors / count:9.2e} {iterations / count:6.2f}")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--lib", default="build/model/libksfer.so")
    parser.add_argument("--frames", type=int, default=1200, help="frames a grid point")
    parser.add_argument("--jobs", type=int, default=multiprocessing.cpu_count())
    parser.add_argument("--out", default="build/model/fer")
    parser.add_argument("--table", help="eight comma-separated LLR entries for die class 0")
    parser.add_argument("--thresholds", help="weight thresholds 1, 2 and 3, comma-separated")
    parser.add_argument("--crossing-frames", type=int, default=3000,
                        help="frames at the upper point around FER 1e-2 when it saw too few errors")
    parser.add_argument("--misdirected-frames", type=int, default=1000)
    parser.add_argument("--grid", action="append", default=[],
                        help="KIND=START:STOP:STEP in dB, replacing the default grid of one experiment")
    parser.add_argument("--only", help="comma-separated experiments of fixed1, float1, fixed2, float2, "
                        "misdirected")
    args = parser.parse_args()

    out = Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    report = open(out / "results.txt", "w")

    def log(line):
        print(line, flush=True)
        report.write(line + "\n")

    table = tuple(int(v) for v in args.table.split(",")) if args.table else LLR_TABLE
    for option in args.grid:
        kind, span = option.split("=")
        start, stop, step = (round(float(v) * 1000) for v in span.split(":"))
        GRIDS[kind] = range(start, stop + 1, step)
    thresholds = tuple(int(v) for v in args.thresholds.split(",")) if args.thresholds else None
    experiments = (args.only.split(",") if args.only
                   else ["fixed1", "float1", "fixed2", "float2", "misdirected"])
    started = time.time()
    log("channel: BPSK over AWGN, Eb/N0 per replica at rate 32768/36864, levels +1 (bit 0) and -1 (bit 1)")
    log(f"quantization: hard at 0, strobe 1 at -{STROBE_DELTA / 1000}, strobe 2 at +{STROBE_DELTA / 1000}")
    log(f"fixed point: LLR table {table} for every replica, budget {BUDGET} iterations, "
        f"weight thresholds {thresholds or 'at their reset values'}")
    log(f"floating point: layered sum-product in the same schedule, exact pattern LLRs, "
        f"budget {BUDGET} iterations, stop on a zero syndrome")
    log(f"frames: {args.frames} a point, {args.crossing_frames} at the point just below FER 1e-2 when it saw "
        f"fewer than {CROSSING_ERRORS} errors, misdirected comparison {args.misdirected_frames} a point, "
        f"frame seeds from {SEED_BASE:#x} up, "
        "the same frames and replica reads in every experiment")

    with multiprocessing.Pool(args.jobs, initializer=init_worker, initargs=(args.lib, table, thresholds)) as pool:
        runner = Runner(pool, args.jobs)
        crossings = {kind: None for kind in ("fixed1", "float1", "fixed2", "float2")}
        curves = {}
        comparison = None
        for kind in [k for k in experiments if k in crossings]:
            results = runner.measure(kind, list(GRIDS[kind]), args.frames)
            pair = bracket(results)
            if pair and results[pair[1]][0] < CROSSING_ERRORS and args.crossing_frames > args.frames:
                upper = pair[1]
                more = runner.measure(kind, [upper], args.crossing_frames, start=args.frames)
                results[upper] = tuple(a + b for a, b in zip(results[upper], more[upper]))
            value, note = crossing(results)
            fer_table(kind, results, log)
            curves[kind] = results
            crossings[kind] = value
            shown = f"{value:.3f}" if value is not None else "none"
            log(f"  {kind}: FER 1e-2 at {shown} dB {note}".rstrip())

        if "misdirected" in experiments:
            comparison = compare_misdirected(runner, args.misdirected_frames, log)
            log("  syndrome weight and zero count per replica: kind, Eb/N0 dB, weight mean and deviation, "
                "zero count mean and deviation, |A - B| mean and 99th percentile")
            points = [("good", CH_AWGN, round(crossings["fixed1"] * 1000) if crossings["fixed1"] else 4000),
                      ("pair", CH_AWGN, round(crossings["fixed2"] * 1000) if crossings["fixed2"] else 1500),
                      ("misdirected", CH_MISDIRECTED, 4000)]
            for row in pool.apply(syndrome_statistics, (points, min(args.frames, 1000))):
                log("    {:12s} {:5.2f} {:7.1f} {:5.1f} {:8.1f} {:5.1f} {:6.1f} {:6.1f}".format(
                    row[0], row[1] / 1000, *row[2:]))

    log("")
    log("summary")
    verdicts = judge(curves, comparison)
    for passed, line in verdicts:
        log(f"{'PASS' if passed else 'FAIL'} fer {line}")
    log(f"run time {time.time() - started:.0f} s on {args.jobs} processes")
    report.close()
    return 0 if all(passed for passed, _ in verdicts) else 1


if __name__ == "__main__":
    sys.exit(main())
