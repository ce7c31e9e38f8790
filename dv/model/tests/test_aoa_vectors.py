# ==============================================================================
# test_aoa_vectors.py : committed AoA unit vectors against their generator
# ==============================================================================

import importlib.util
from pathlib import Path

import pytest

from mub_model import aoa

ROOT = Path(__file__).resolve().parents[3]
CASES = ROOT / "dv" / "tests" / "cases" / "aoa"
spec = importlib.util.spec_from_file_location("aoa_model_vectors",
                                              ROOT / "dv" / "scripts" / "aoa_model_vectors.py")
vectors = importlib.util.module_from_spec(spec)
spec.loader.exec_module(vectors)


def command_of(path):
    first = path.read_text().splitlines()[0]
    prefix = "# written by dv/scripts/aoa_model_vectors.py "
    assert first.startswith(prefix)
    return first[len(prefix):].split()


@pytest.mark.parametrize("name", ["lags.txt", "cal.txt"])
def test_committed_vectors_match_the_model(tmp_path, name):
    vectors.main(command_of(CASES / name) + ["--out", str(tmp_path)])
    assert (tmp_path / name).read_text() == (CASES / name).read_text()


def rows(name):
    return [line.split() for line in (CASES / name).read_text().splitlines()
            if line and not line.startswith("#")]


def test_lag_vectors_reach_every_rule():
    table = [[int(v) for v in row] for row in rows("lags.txt")]
    assert all(len(row) == 21 for row in table)
    columns = vectors.COLUMNS.split()
    seen = {name: {row[columns.index(name)] for row in table} for name in columns}
    assert seen["invalid"] == {0, 1} and seen["clip"] == {0, 1}
    assert seen["aoa_frame"] == {0, 1} and seen["n_seg"] == {1, 2, 4}
    assert {0, 14} <= seen["k"] and 32768 in seen["c15"] and 255 in seen["c15"]
    assert {-32768, 32767} <= seen["pdoa"] and {-16302, 16302} <= seen["angle"]
    valid = [row for row in table if row[columns.index("invalid")] == 0
             and row[columns.index("aoa_frame")] == 1]
    assert len(valid) > 1000


def test_calibration_vectors_hold_whole_runs():
    runs = []
    for row in rows("cal.txt"):
        if row[0] == "run":
            runs.append(dict(log2n=int(row[2]), frames=[]))
        elif row[0] == "frame":
            runs[-1]["frames"].append([int(v) for v in row[1:]])
        else:
            runs[-1]["result"] = [int(v) for v in row[1:]]
    assert {run["log2n"] for run in runs} >= set(range(9)) | {12}
    columns = vectors.COLUMNS.split()
    for run in runs:
        counted = [f[columns.index("raw")] for f in run["frames"]
                   if f[columns.index("invalid")] == 0]
        assert len(counted) == 1 << min(run["log2n"], 8) == run["result"][5]
        done = aoa.calibrate(counted, run["log2n"])
        assert run["result"][:5] == [done.mean, done.coherence, done.magnitude, done.sum_re,
                                     done.sum_im]
    assert any(len(run["frames"]) > run["result"][5] for run in runs)
