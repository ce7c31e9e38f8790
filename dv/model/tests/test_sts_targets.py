# ==============================================================================
# test_sts_targets.py : run list and score of the STS check measurement
# ==============================================================================

import importlib.util
from pathlib import Path

SCRIPTS = Path(__file__).resolve().parents[2] / "scripts"
spec = importlib.util.spec_from_file_location("sts_targets", SCRIPTS / "sts_targets.py")
sts_targets = importlib.util.module_from_spec(spec)
spec.loader.exec_module(sts_targets)


def test_run_list():
    entries = sts_targets.run_list(runs=3, frames=5, first_seed=10)
    assert len(entries) == len(sts_targets.POINTS)
    seeds = [seed for entry in entries for seed in entry["seeds"]]
    assert len(seeds) == len(set(seeds)) == 3 * len(entries)
    attack = [entry for entry in entries if "+attack" in entry["plusargs"]]
    assert attack and all(" attack " in entry["pre"][0] for entry in attack)
    for entry in entries:
        assert "+frames=5" in entry["plusargs"]
        assert entry["top"] == "tb_sts_targets"


def write_run(build, name, seed, lines):
    folder = build / f"target_sts_{name}_s{seed}"
    folder.mkdir(parents=True)
    (folder / "sts.csv").write_text("".join(line + "\n" for line in lines))


def all_points(build, frames):
    for name, *_ in sts_targets.POINTS:
        write_run(build, name, 1, [f"{name},1,{f},0000,0,{f - 1},60,3,{2 * f - 3}"
                                   for f in range(frames)])


def test_score_counts(tmp_path, capsys):
    all_points(tmp_path, 4)
    write_run(tmp_path, "attack_p20_n1_extra", 2, [])
    assert sts_targets.score(tmp_path, 4) == 0
    out = capsys.readouterr().out
    line = next(l for l in out.splitlines() if l.startswith("single_m15_n1 "))
    # STS_DIFF -1 to 2 gives a mean of 0.5, an RMS of sqrt(1.5) and a p95 of 2
    assert line.split() == ["single_m15_n1", "4", "0", "0.000", "4", "0.5", "1.2", "2", "0",
                            "0"]


def test_score_early_late_and_fails(tmp_path, capsys):
    all_points(tmp_path, 2)
    write_run(tmp_path, "single_p20_n1", 2, ["single_p20_n1,2,0,0080,1,-700,90,0,-700",
                                             "single_p20_n1,2,1,0080,1,0,0,0,0"])
    assert sts_targets.score(tmp_path, 0) == 0
    line = next(l for l in capsys.readouterr().out.splitlines()
                if l.startswith("single_p20_n1 "))
    # the second failing frame has no STS path and is left out of the statistics
    assert line.split()[:5] == ["single_p20_n1", "4", "2", "0.500", "3"]
    assert line.split()[-2:] == ["1", "0"]


def test_score_refuses_bad_input(tmp_path, capsys):
    all_points(tmp_path, 2)
    assert sts_targets.score(tmp_path, 3) == 1
    write_run(tmp_path, "single_m15_n1", 5, ["single_m15_n1,5,0,0000,0,1,60"])
    assert sts_targets.score(tmp_path, 2) == 1
    assert "unparsed line" in capsys.readouterr().out
    (tmp_path / "target_sts_single_m15_n1_s9").mkdir()
    assert sts_targets.score(tmp_path, 0) == 1
