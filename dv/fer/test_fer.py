#!/usr/bin/env python3
"""Decisions of fer.py on made-up frame-error counts."""

import math
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
import fer  # noqa: E402

FRAMES = 1200
SLOPE = 15.0
CROSSINGS = {"fixed1": 4.010, "float1": 3.940, "fixed2": 1.370, "float2": 1.310}
FIGURES = ("one replica", "two replicas", "gain", "misdirected")


def curve(grid, crossing_db, frames=FRAMES):
    """Counts of a curve whose log FER falls SLOPE decades a dB through 1e-2 at crossing_db."""
    results = {}
    for snr in grid:
        rate = 10.0 ** (-2.0 - SLOPE * (snr / 1000.0 - crossing_db))
        results[snr] = (round(frames * min(rate, 1.0)), frames, 0)
    return results


def curves(grids=fer.GRIDS, **crossings):
    return {kind: curve(grids[kind], crossings.get(kind, value)) for kind, value in CROSSINGS.items()}


def comparison(good_errors=(1000, 370, 20), mixed_errors=(1000, 370, 20), frames=1000):
    points = list(fer.GRIDS["misdirected"])
    good = {snr: (errors, frames, 0) for snr, errors in zip(points, good_errors)}
    mixed = {snr: (errors, frames, 0) for snr, errors in zip(points, mixed_errors)}
    return good, mixed


def outcome(verdicts):
    assert len(verdicts) == len(FIGURES)
    return {figure: passed for figure, (passed, _) in zip(FIGURES, verdicts)}


def failed(verdicts):
    return {figure for figure, passed in outcome(verdicts).items() if not passed}


def test_all_met():
    verdicts = fer.judge(curves(), comparison())
    assert failed(verdicts) == set(), verdicts
    for kind, expected in CROSSINGS.items():
        value, reason = fer.measured_crossing(curves()[kind], fer.GRIDS[kind])
        assert reason == "" and abs(value - expected) < 0.005, (kind, value, reason)


def test_no_crossing_on_grid():
    verdicts = fer.judge(curves(fixed1=4.200), comparison())
    assert failed(verdicts) == {"one replica", "gain"}, verdicts
    assert "not measured" in verdicts[0][1] and "not bracketed" in verdicts[0][1], verdicts


def test_crossing_below_grid():
    verdicts = fer.judge(curves(float2=1.200), comparison())
    assert failed(verdicts) == {"two replicas"}, verdicts


def test_upper_point_without_errors():
    data = curves()
    data["float1"][3925] = (20, FRAMES, 0)
    data["float1"][3950] = (0, FRAMES, 0)
    value, note = fer.crossing(data["float1"])
    assert value is not None and note, (value, note)
    assert failed(fer.judge(data, comparison())) == {"one replica"}


def test_missing_point():
    data = curves()
    del data["fixed2"][1325]
    verdicts = fer.judge(data, comparison())
    assert failed(verdicts) == {"two replicas", "gain"}, verdicts
    assert "no frames at 1.325 dB" in verdicts[1][1], verdicts


def test_point_without_frames():
    data = curves()
    data["float2"][1300] = (0, 0, 0)
    assert failed(fer.judge(data, comparison())) == {"two replicas"}


def test_nan():
    data = curves()
    data["fixed1"][4000] = (math.nan, FRAMES, 0)
    assert failed(fer.judge(data, comparison())) == {"one replica", "gain"}
    good, mixed = comparison()
    mixed[3900] = (math.nan, 1000, 0)
    assert failed(fer.judge(curves(), (good, mixed))) == {"misdirected"}


def test_curve_not_run():
    data = curves()
    del data["float1"]
    verdicts = fer.judge(data, None)
    assert failed(verdicts) == {"one replica", "misdirected"}, verdicts
    assert "float1 not run" in verdicts[0][1] and "not run" in verdicts[3][1], verdicts


def test_misdirected_rate():
    assert failed(fer.judge(curves(), comparison(mixed_errors=(1000, 380, 20)))) == set()
    assert failed(fer.judge(curves(), comparison(mixed_errors=(1000, 381, 20)))) == {"misdirected"}
    assert failed(fer.judge(curves(), comparison(mixed_errors=(990, 370, 20)))) == set()
    assert failed(fer.judge(curves(), comparison(good_errors=(1000, 370, 31)))) == {"misdirected"}
    good, mixed = comparison()
    del mixed[4000]
    assert failed(fer.judge(curves(), (good, mixed))) == {"misdirected"}


def test_targets_missed():
    # the committed grids hold only crossings that meet the first three targets, so wider ones are used
    grids = dict(fer.GRIDS)
    grids.update({kind: range(1000, 5001, 25) for kind in CROSSINGS})
    assert failed(fer.judge(curves(grids), comparison(), grids)) == set()
    assert failed(fer.judge(curves(grids, float1=3.700), comparison(), grids)) == {"one replica"}
    assert failed(fer.judge(curves(grids, float1=4.300), comparison(), grids)) == {"one replica"}
    assert failed(fer.judge(curves(grids, float2=1.050), comparison(), grids)) == {"two replicas"}
    assert failed(fer.judge(curves(grids, fixed2=1.600, float2=1.500), comparison(), grids)) == {"gain"}
    verdicts = fer.judge(curves(grids, fixed1=3.800, float1=3.750), comparison(), grids)
    assert failed(verdicts) == {"gain"} and "over one: +2.4" in verdicts[2][1], verdicts


def main():
    tests = [value for name, value in sorted(globals().items()) if name.startswith("test_")]
    for test in tests:
        test()
    print(f"PASS test_fer: {len(tests)} tests")


if __name__ == "__main__":
    main()
