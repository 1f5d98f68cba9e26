#!/usr/bin/env python3
"""Causes of the two-replica error floor of the fixed-point decoder."""

import argparse
import ctypes
import multiprocessing
import sys
import time
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))
import fer  # noqa: E402

MERGE_LIMIT = 63
MESSAGE_LIMIT = 31
POSTERIOR_LIMIT = 127

# name, weights (None keeps the classifier's), merge, message and posterior limits, budget
VARIANTS = [
    ("reference", None, MERGE_LIMIT, MESSAGE_LIMIT, POSTERIOR_LIMIT, fer.BUDGET),
    ("weights 1", (3, 3), MERGE_LIMIT, MESSAGE_LIMIT, POSTERIOR_LIMIT, fer.BUDGET),
    ("weights 3/4", (2, 2), MERGE_LIMIT, MESSAGE_LIMIT, POSTERIOR_LIMIT, fer.BUDGET),
    ("merge 21", None, 21, MESSAGE_LIMIT, POSTERIOR_LIMIT, fer.BUDGET),
    ("merge 127", None, 127, MESSAGE_LIMIT, POSTERIOR_LIMIT, fer.BUDGET),
    ("messages 63", None, MERGE_LIMIT, 63, POSTERIOR_LIMIT, fer.BUDGET),
    ("messages 63, posteriors 255", None, MERGE_LIMIT, 63, 255, fer.BUDGET),
    ("60 iterations", None, MERGE_LIMIT, MESSAGE_LIMIT, POSTERIOR_LIMIT, 60),
    ("200 iterations", None, MERGE_LIMIT, MESSAGE_LIMIT, POSTERIOR_LIMIT, 200),
    ("weights 1, 60 iterations", (3, 3), MERGE_LIMIT, MESSAGE_LIMIT, POSTERIOR_LIMIT, 60),
]

checks = None
column_degree = None


def init_worker(lib_path):
    global checks, column_degree
    fer.init_worker(lib_path, fer.LLR_TABLE, None)
    fer.model.ks_fer_decode_variant.argtypes = [ctypes.c_int] * 8 + [ctypes.POINTER(ctypes.c_int)]
    fer.model.ks_fer_variant_wrong.argtypes = [ctypes.c_int, ctypes.POINTER(ctypes.c_int), ctypes.c_int]
    checks = np.concatenate([index.T for index in fer.decoder.layers])
    column_degree = np.bincount(checks.ravel() // fer.decoder.z, minlength=fer.decoder.nb) // fer.decoder.z


def new_frame(snr_mdb, seed):
    model = fer.model
    handle = model.ks_frame_new_data(fer.CODE_SLOT, ctypes.c_uint(seed))
    model.ks_frame_read(handle, 0, fer.CH_AWGN, snr_mdb, 0, ctypes.c_uint(seed))
    model.ks_frame_read(handle, 1, fer.CH_AWGN, snr_mdb, 0, ctypes.c_uint(seed ^ 0x5A5A5A5A))
    syndromes = (model.ks_frame_syndrome_weight(handle, 0), model.ks_frame_syndrome_weight(handle, 1))
    verdict = model.ks_classify(1, 1, model.ks_frame_zero_count(handle, 0), model.ks_frame_zero_count(handle, 1),
                                *syndromes)
    return handle, syndromes, (verdict & 3, (verdict >> 2) & 3)


def decode(handle, weights, merge, message, posterior, budget):
    result = (ctypes.c_int * 2)()
    errors = fer.model.ks_fer_decode_variant(fer.CODE_SLOT, handle, budget, weights[0], weights[1], merge, message,
                                             posterior, result)
    return errors, result[0], result[1]


def trapping_set(handle):
    """Wrong bits, odd-degree checks, checks that join two of them, column degrees and LLR sums of the reads."""
    room = 4096
    wrong = (ctypes.c_int * room)()
    count = fer.model.ks_fer_variant_wrong(handle, wrong, room)
    bits = np.array(wrong[:min(count, room)])
    touched = np.isin(checks, bits).sum(axis=1)
    odd = int(np.count_nonzero(touched % 2))
    pairs = int(np.count_nonzero(touched == 2))
    degrees = [int(column_degree[b // fer.decoder.z]) for b in bits] if count <= 16 else []
    table = np.array(fer.LLR_TABLE)
    n = fer.decoder.n
    reads = table[fer.frame_patterns(handle, 0, n)[bits]] + table[fer.frame_patterns(handle, 1, n)[bits]]
    signed = np.where(fer.codeword_of(handle, n)[bits] == 1, -reads, reads)
    return count, odd, pairs, degrees, [int(v) for v in signed] if count <= 16 else []


def scan_block(task):
    """Reference decodes of a block of frames; returns the failing ones and the weight tally."""
    snr_mdb, first, count = task
    failing = []
    weights_seen = {}
    for index in range(first, first + count):
        handle, syndromes, weights = new_frame(snr_mdb, fer.SEED_BASE + index)
        weights_seen[weights] = weights_seen.get(weights, 0) + 1
        reference = decode(handle, weights, MERGE_LIMIT, MESSAGE_LIMIT, POSTERIOR_LIMIT, fer.BUDGET)
        if index % 50 == 0 or reference[0] or not reference[2]:
            # the variant must agree with the model decoder on the frames it is used for
            fer.model.ks_frame_merge(handle, 0, weights[0], 0, weights[1])
            converged = fer.model.ks_decode(fer.CODE_SLOT, handle, fer.BUDGET)
            model_result = (fer.model.ks_dec_bit_errors(handle), fer.model.ks_dec_iterations(handle), converged)
            if model_result != reference:
                raise SystemExit(f"variant decoder differs from the model on frame {index}: "
                                 f"{reference} against {model_result}")
        if reference[0] or not reference[2]:
            failing.append((snr_mdb, index, syndromes, weights))
        fer.model.ks_frame_free(handle)
    return snr_mdb, count, failing, weights_seen


def study_frame(failure):
    snr_mdb, index, syndromes, weights = failure
    handle, _, _ = new_frame(snr_mdb, fer.SEED_BASE + index)
    rows = []
    for name, forced, merge, message, posterior, budget in VARIANTS:
        errors, iterations, converged = decode(handle, forced or weights, merge, message, posterior, budget)
        shape = trapping_set(handle) if name in ("reference", "200 iterations") else None
        rows.append((name, errors, iterations, converged, shape))

    n = fer.decoder.n
    table = fer.pattern_llr(fer.sigma_of(snr_mdb), fer.STROBE_DELTA / 1000.0)
    llr = table[fer.frame_patterns(handle, 0, n)] + table[fer.frame_patterns(handle, 1, n)]
    codeword = fer.codeword_of(handle, n)
    for budget in (fer.BUDGET, 60):
        decoded, converged, iterations = fer.decoder.decode(llr, budget)
        errors = int(np.count_nonzero(decoded != codeword))
        rows.append((f"sum-product, {budget} iterations", errors, iterations, int(converged), None))
    fer.model.ks_frame_free(handle)
    return failure, rows


def sweep_block(task):
    """Frame errors of one variant over a block of frames."""
    snr_mdb, first, count, variant = task
    name, forced, merge, message, posterior, budget = variant
    errors = 0
    for index in range(first, first + count):
        handle, _, weights = new_frame(snr_mdb, fer.SEED_BASE + index)
        wrong, _, converged = decode(handle, forced or weights, merge, message, posterior, budget)
        errors += bool(wrong or not converged)
        fer.model.ks_frame_free(handle)
    return snr_mdb, name, errors


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--lib", default="build/model/libksfer.so")
    parser.add_argument("--points", default="1.6,1.7,1.8", help="Eb/N0 of each replica in dB, comma-separated")
    parser.add_argument("--frames", type=int, default=6000)
    parser.add_argument("--sweep", default="", help="comma-separated variant names to run over every frame")
    parser.add_argument("--jobs", type=int, default=3)
    parser.add_argument("--out", default="build/model/floor")
    args = parser.parse_args()

    out = Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    report = open(out / "results.txt", "w")

    def log(line):
        print(line, flush=True)
        report.write(line + "\n")

    points = [round(float(v) * 1000) for v in args.points.split(",")]
    started = time.time()
    block = max(1, args.frames // (args.jobs * 4))
    tasks = [(snr, first, min(block, args.frames - first)) for snr in points for first in range(0, args.frames, block)]
    log(f"two equal replicas, frames 0 to {args.frames - 1} from seed {fer.SEED_BASE:#x} at each point, "
        f"reference limits: merge {MERGE_LIMIT}, message minimum {MESSAGE_LIMIT}, posterior {POSTERIOR_LIMIT}, "
        f"budget {fer.BUDGET}")

    with multiprocessing.Pool(args.jobs, initializer=init_worker, initargs=(args.lib,)) as pool:
        failing = []
        tally = {snr: {} for snr in points}
        for snr, _, found, weights_seen in pool.imap_unordered(scan_block, tasks):
            failing += found
            for key, value in weights_seen.items():
                tally[snr][key] = tally[snr].get(key, 0) + value
        failing.sort()
        for snr in points:
            errors = sum(1 for f in failing if f[0] == snr)
            split = ", ".join(f"{a}/{b}: {n}" for (a, b), n in sorted(tally[snr].items(), reverse=True))
            log(f"  {snr / 1000:.3f} dB: {errors} frame errors in {args.frames}, weight codes {split}")

        log("failing frames: Eb/N0 dB, frame index, syndrome weights, weight codes")
        log("  then per run: wrong bits, iterations, converged, and for two runs (wrong bits, odd checks), "
            "the checks joining two wrong bits, the column degrees of the wrong bits and the sum of their two read "
            "LLRs toward the transmitted bit")
        still = {}
        for failure, rows in pool.imap(study_frame, failing):
            snr, index, syndromes, weights = failure
            log(f"  {snr / 1000:.3f} {index:6d} {syndromes[0]:5d} {syndromes[1]:5d} {weights[0]}/{weights[1]}")
            for name, errors, iterations, converged, shape in rows:
                detail = (f" ({shape[0]}, {shape[1]}), {shape[2]} joining checks, degrees {shape[3]}, "
                          f"reads {shape[4]}" if shape else "")
                log(f"      {name:30s} {errors:5d} {iterations:4d} {converged}{detail}")
                still[name] = still.get(name, 0) + bool(errors or not converged)
        log(f"failing frames that still fail, of {len(failing)}")
        for name, count in still.items():
            log(f"  {name:30s} {count:5d}")
        report.flush()

        sweeps = [v for v in VARIANTS if v[0] in args.sweep.split(",")]
        if sweeps:
            tasks = [(snr, first, min(block, args.frames - first), variant)
                     for variant in sweeps for snr in points for first in range(0, args.frames, block)]
            totals = {}
            for snr, name, errors in pool.imap_unordered(sweep_block, tasks):
                totals[(name, snr)] = totals.get((name, snr), 0) + errors
            log("every frame under a changed rule: run, Eb/N0 dB, frame errors")
            for variant in sweeps:
                for snr in points:
                    log(f"  {variant[0]:30s} {snr / 1000:.3f} {totals[(variant[0], snr)]:5d} in {args.frames}")

    log(f"run time {time.time() - started:.0f} s on {args.jobs} processes")
    report.close()


if __name__ == "__main__":
    main()
