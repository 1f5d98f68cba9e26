#!/usr/bin/env python3
"""Read-threshold tracking of one die class on the TLC channel of the C model."""

import argparse
import ctypes
import multiprocessing
import sys
import time
from pathlib import Path

CH_TLC = 1
CFG_STROBE_DELTA = 0
CFG_TLC_DRIFT = 2
REG_CAL_SCALE = 8
CODE_SLOT = 0
DIE_CLASS = 0
NO_DECODE = 0x20

STROBE_DELTA = 350
TLC_DRIFT = -400
SNR_MDB = 7150
BUDGET = 20
CAL_SCALE = 6
RESET_TABLE = (12, 0, 3, -3, 3, -3, 0, -12)

# reset values of the tracking registers
TRACK_MIN_COUNT = 4096
TRACK_GAIN = 16
TRACK_DEAD_BAND = 2
TRACK_STEP_MAX = 16
TRACK_LIMIT = 64

# one seed block for each phase, so that no frame is both counted and measured
WALK_SEEDS = 0x4B560000
DERIVE_SEEDS = 0x4B570000
MEASURE_SEEDS = 0x4B530000

model = None


def load(path):
    lib = ctypes.CDLL(path)
    lib.ks_track_low.restype = ctypes.c_uint
    lib.ks_track_high.restype = ctypes.c_uint
    lib.ks_cal_total.restype = ctypes.c_uint
    lib.ks_cal_derive.restype = ctypes.c_uint
    return lib


def init_worker(lib_path):
    global model
    model = load(lib_path)
    if model.ks_code_load_default(CODE_SLOT) != 0:
        raise SystemExit("default code does not build")
    model.ks_channel_set(CFG_STROBE_DELTA, STROBE_DELTA)
    model.ks_channel_set(CFG_TLC_DRIFT, TLC_DRIFT)


def read_and_decode(seed, offsets, snr_mdb):
    """Pass 0 of replica A alone; returns the frame handle, whether it was corrected and A's weight code."""
    handle = model.ks_frame_new_data(CODE_SLOT, ctypes.c_uint(seed))
    model.ks_frame_read(handle, 0, CH_TLC, snr_mdb, offsets, ctypes.c_uint(seed))
    verdict = model.ks_classify(1, 0, model.ks_frame_zero_count(handle, 0), model.ks_frame_zero_count(handle, 1),
                                model.ks_frame_syndrome_weight(handle, 0), model.ks_frame_syndrome_weight(handle, 1))
    if verdict & NO_DECODE:
        return handle, False, 0
    weight = verdict & 3
    model.ks_frame_merge(handle, DIE_CLASS, weight, DIE_CLASS, 0)
    converged = model.ks_decode(CODE_SLOT, handle, BUDGET) == 1
    return handle, converged and model.ks_dec_crc_ok(handle) == 1, weight


def measure_block(task):
    """Frame errors of pass 0 at one offset with one table; an error is any frame not decoded to its codeword."""
    offset, table, snr_mdb, first, count = task
    for pattern, value in enumerate(table):
        model.ks_llr_table_set(DIE_CLASS, pattern, value)
    offsets = model.ks_sense_offsets(0, 0, 1, offset)
    errors = unconverged = 0
    for index in range(first, first + count):
        handle, corrected, _ = read_and_decode(MEASURE_SEEDS + index, offsets, snr_mdb)
        if not (corrected and model.ks_dec_bit_errors(handle) == 0):
            errors += 1
            unconverged += model.ks_dec_converged(handle) != 1
        model.ks_frame_free(handle)
    return errors, unconverged


def measure(pool, jobs, offset, table, snr_mdb, frames):
    block = max(1, frames // (4 * jobs))
    tasks = [(offset, table, snr_mdb, first, min(block, frames - first)) for first in range(0, frames, block)]
    results = pool.map(measure_block, tasks)
    return sum(r[0] for r in results), sum(r[1] for r in results)


def walk(snr_mdb, max_frames, extra_decisions, log):
    """Tracks the class from T = 0; returns the settling point and the decisions after it."""
    model.ks_cal_reset()
    model.ks_reg_defaults()
    model.ks_llr_table_default(DIE_CLASS)
    model.ks_track_params(TRACK_MIN_COUNT, TRACK_GAIN, TRACK_DEAD_BAND, TRACK_STEP_MAX, TRACK_LIMIT)
    model.ks_track_enable(1)

    counted = 0
    settled = None
    after = []
    log("  decisions: frames read, frames counted, A, L, H, new offset, T moved")
    for index in range(max_frames):
        offset = model.ks_track_offset(DIE_CLASS)
        offsets = model.ks_sense_offsets(0, 0, 1, offset)
        handle, corrected, weight = read_and_decode(WALK_SEEDS + index, offsets, snr_mdb)
        if corrected:
            record = model.ks_sense_record(offsets)
            model.ks_cal_count_frame_tracked(CODE_SLOT, handle, DIE_CLASS, weight, record, DIE_CLASS, 0, 0)
            counted += 1
        model.ks_frame_free(handle)
        if not model.ks_track_pending(DIE_CLASS):
            continue

        anchor = model.ks_track_anchor(DIE_CLASS)
        low = model.ks_track_low(DIE_CLASS)
        high = model.ks_track_high(DIE_CLASS)
        decision = model.ks_track_decision(DIE_CLASS)
        moved = model.ks_track_move(DIE_CLASS)
        if moved < 0:
            raise SystemExit("tracking move refused by the model")
        log(f"    {index + 1:6d} {counted:6d} {anchor:4d} {low:6d} {high:6d} {decision:4d} {'yes' if moved else 'no'}")
        if settled is None and not moved:
            settled = (index + 1, counted, model.ks_track_offset(DIE_CLASS))
        elif settled is not None:
            after.append(decision)
            if len(after) == extra_decisions:
                break
    return settled, after


def derive(snr_mdb, offset, frames, scale):
    """Counts frames read at the offset after a clear and derives the class; returns counted frames and entries."""
    model.ks_cal_clear()
    model.ks_llr_table_default(DIE_CLASS)
    model.ks_reg_set(REG_CAL_SCALE, scale)
    offsets = model.ks_sense_offsets(0, 0, 1, offset)
    counted = 0
    for index in range(frames):
        handle, corrected, weight = read_and_decode(DERIVE_SEEDS + index, offsets, snr_mdb)
        if corrected:
            model.ks_cal_count_frame(CODE_SLOT, handle, DIE_CLASS, weight, DIE_CLASS, 0)
            counted += 1
        model.ks_frame_free(handle)
    derived = model.ks_cal_derive()
    if not derived & (1 << DIE_CLASS):
        return counted, None
    return counted, tuple(model.ks_llr_table_get(DIE_CLASS, p) for p in range(8))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--lib", default="build/model/libksfer.so")
    parser.add_argument("--snr", type=float, default=SNR_MDB / 1000.0, help="Eb/N0 in dB")
    parser.add_argument("--walk-frames", type=int, default=3000, help="most frames read while tracking")
    parser.add_argument("--after", type=int, default=8, help="decisions followed after the class settles")
    parser.add_argument("--derive-frames", type=int, default=200, help="frames read for the derivation")
    parser.add_argument("--frames", type=int, default=5000, help="frames of each frame-error rate")
    parser.add_argument("--cal-scale", type=int, default=CAL_SCALE, help="CAL_SCALE of the derivation")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--out", default="build/model/track")
    args = parser.parse_args()

    out = Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    report = open(out / "results.txt", "w")

    def log(line):
        print(line, flush=True)
        report.write(line + "\n")

    snr_mdb = round(args.snr * 1000)
    started = time.time()
    log(f"channel: TLC, drift {TLC_DRIFT / 1000}, Eb/N0 {snr_mdb / 1000:.3f} dB, replica A alone, "
        f"budget {BUDGET} iterations, die class {DIE_CLASS}")
    log(f"tracking: from T = 0, TRACK_MIN_COUNT {TRACK_MIN_COUNT}, TRACK_GAIN {TRACK_GAIN}, "
        f"TRACK_DEAD_BAND {TRACK_DEAD_BAND}, TRACK_STEP_MAX {TRACK_STEP_MAX}, TRACK_LIMIT {TRACK_LIMIT}, "
        "reset entries, a frame counted only when corrected")
    log("settled: at the first decision that leaves T unchanged")

    init_worker(args.lib)
    settled, after = walk(snr_mdb, args.walk_frames, args.after, log)
    failures = []
    if settled is None:
        log(f"  not settled within {args.walk_frames} frames, T = {model.ks_track_offset(DIE_CLASS)}")
        failures.append("settling")
        report.close()
        return 1
    read, counted, offset = settled
    log(f"  settled at T = {offset} after {counted} counted frames ({read} read), "
        f"moves {model.ks_track_moves()}")
    if len(after) < args.after:
        log(f"  only {len(after)} of {args.after} decisions after settling within {args.walk_frames} frames")
        failures.append("decisions after settling")
    log(f"  offsets of the decisions after settling: {', '.join(str(v) for v in after)}")

    derive_counted, table = derive(snr_mdb, offset, args.derive_frames, args.cal_scale)
    if table is None:
        log(f"  derivation at T = {offset} passed no class from {derive_counted} counted frames")
        failures.append("derivation")
    else:
        log(f"  derived at T = {offset}, CAL_SCALE {args.cal_scale}, from {derive_counted} counted frames of "
            f"{args.derive_frames}: entries {table}")

    runs = [("zero offsets, reset entries", 0, RESET_TABLE),
            (f"T = {offset}, reset entries", offset, RESET_TABLE)]
    if table is not None:
        runs.append((f"T = {offset}, derived entries", offset, table))
    log(f"  pass-0 frame-error rate over frames from seed {MEASURE_SEEDS:#x} up: run, frames, errors, "
        "of them not converged, FER")
    with multiprocessing.Pool(args.jobs, initializer=init_worker, initargs=(args.lib,)) as pool:
        for name, run_offset, run_table in runs:
            errors, unconverged = measure(pool, args.jobs, run_offset, run_table, snr_mdb, args.frames)
            log(f"    {name:32s} {args.frames:6d} {errors:6d} {unconverged:6d} {errors / args.frames:9.2e}")

    log("")
    log("summary")
    if failures:
        log(f"FAIL track not measured: {', '.join(failures)}")
    else:
        log(f"PASS track settled at T = {offset} after {counted} counted frames")
    log(f"run time {time.time() - started:.0f} s on {args.jobs} processes")
    report.close()
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
