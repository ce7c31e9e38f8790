# ==============================================================================
# test_scripts.py : vector generator, timestamp scorer and BER script
# ==============================================================================

import importlib.util
import subprocess
import sys
import zlib
from pathlib import Path

import numpy as np
import pytest

from mub_model import framing, transmit

SCRIPTS = Path(__file__).resolve().parents[2] / "scripts"
FRAME_KEYS = ["rate", "mhr_len", "payload_len", "n_rep", "lane", "samples", "sfd_offset",
              "hcs", "crc32"]


def load_script(name):
    spec = importlib.util.spec_from_file_location(name, SCRIPTS / f"{name}.py")
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    return module


gen_tx_vectors = load_script("gen_tx_vectors")
ts_score = load_script("ts_score")
ber_float = load_script("ber_float")


# ------------------------------------------------------------------------------
# gen_tx_vectors
# ------------------------------------------------------------------------------
def read_packet(path):
    """Octets of packet.txt, checking the beat rules on the way."""
    lines = path.read_text().splitlines()
    octets = bytearray()
    for index, line in enumerate(lines):
        data, keep, last = line.split()
        assert len(data) == 8 and len(keep) == 1
        data, keep, last = int(data, 16), int(keep, 16), int(last)
        assert last == (index == len(lines) - 1)
        if not last:
            assert keep == 0xF
        assert keep & (keep + 1) == 0
        count = bin(keep).count("1")
        assert data >> (8 * count) == 0
        octets += data.to_bytes(4, "little")[:count]
    return bytes(octets)


def read_frame(path):
    pairs = [line.split("=", 1) for line in path.read_text().splitlines()]
    return [key for key, _ in pairs], {key: value for key, value in pairs}


def generate(tmp_path, *arguments):
    out = tmp_path / "case"
    argv = list(arguments) + ["--out", str(out)]
    assert gen_tx_vectors.main(argv) == 0
    return out


@pytest.mark.parametrize("rate,mhr,length,lane", [(0, 0, 1, 0), (3, 2, 12, 1), (5, 16, 37, 2)])
def test_gen_tx_vectors_outputs(tmp_path, rate, mhr, length, lane):
    out = generate(tmp_path, "--rate", str(rate), "--mhr", str(mhr), "--len", str(length),
                   "--nrep", "16", "--lane", str(lane), "--seed", "3")
    octets = read_packet(out / "packet.txt")
    assert len(octets) == mhr + length
    keys, info = read_frame(out / "frame.txt")
    assert keys == FRAME_KEYS + ["model_decode"]
    assert info["model_decode"] == "1"

    frame = transmit(rate, octets[:mhr], octets[mhr:], 16)
    dac = np.loadtxt(out / "dac.txt", dtype=np.int64, ndmin=2)
    assert np.array_equal(dac, frame.iq)
    assert int(info["samples"]) == len(dac) == frame.num_samples
    assert int(info["sfd_offset"]) == 2048 * 24
    assert int(info["hcs"]) == framing.hcs(framing.phy_header(rate, mhr, length), octets[:mhr])
    assert int(info["crc32"]) == zlib.crc32(octets[mhr:])
    assert [int(info[key]) for key in ("rate", "mhr_len", "payload_len", "n_rep", "lane")] == [
        rate, mhr, length, 16, lane]


def test_gen_tx_vectors_seed(tmp_path):
    common = ["--rate", "1", "--mhr", "3", "--len", "40", "--nrep", "16", "--lane", "0"]
    first = read_packet(generate(tmp_path / "a", *common, "--seed", "1") / "packet.txt")
    again = read_packet(generate(tmp_path / "b", *common, "--seed", "1") / "packet.txt")
    other = read_packet(generate(tmp_path / "c", *common, "--seed", "2") / "packet.txt")
    assert first == again
    assert first != other


def test_gen_tx_vectors_empty_packet(tmp_path):
    out = generate(tmp_path, "--rate", "2", "--mhr", "0", "--len", "0", "--nrep", "16",
                   "--lane", "0", "--seed", "1")
    assert (out / "packet.txt").read_text() == "00000000 0 1\n"
    _, info = read_frame(out / "frame.txt")
    assert int(info["samples"]) == 2048 * 24 + 4096 * 3


@pytest.mark.parametrize("mode,length", [(None, 4 + 1501), ("long", 4 + 1501), ("short", 3),
                                         ("cut", 2100)])
def test_gen_tx_vectors_bad_len(tmp_path, mode, length):
    flag = ["--bad-len"] + ([mode] if mode else [])
    out = generate(tmp_path, "--rate", "0", "--mhr", "4", "--len", "10", "--nrep", "16",
                   "--lane", "0", "--seed", "4", *flag)
    assert len(read_packet(out / "packet.txt")) == length
    assert (out / "dac.txt").read_text() == ""
    keys, info = read_frame(out / "frame.txt")
    assert keys[:9] == FRAME_KEYS
    assert int(info["samples"]) == 0
    assert int(info["packet_len"]) == length
    assert info["bad_len"] == (mode or "long")


@pytest.mark.parametrize("argv", [
    ["--rate", "6", "--mhr", "0", "--len", "0"],
    ["--rate", "0", "--mhr", "17", "--len", "0"],
    ["--rate", "0", "--mhr", "0", "--len", "1501"],
    ["--rate", "0", "--mhr", "0", "--len", "0", "--bad-len", "short"],
])
def test_gen_tx_vectors_rejects(tmp_path, argv):
    with pytest.raises(SystemExit) as raised:
        gen_tx_vectors.main(argv + ["--nrep", "16", "--lane", "0", "--seed", "1",
                                    "--out", str(tmp_path)])
    assert raised.value.code != 0


# ------------------------------------------------------------------------------
# ts_score
# ------------------------------------------------------------------------------
def write_csv(tmp_path, text):
    path = tmp_path / "ts.csv"
    path.write_text(text)
    return path


def test_ts_score_pass(tmp_path, capsys):
    # Errors of 0, +3 and -3 units: RMS 14.2 ps
    path = write_csv(tmp_path, "true,reported\n1000,1000\n2000,2003\n3000,2997\n")
    assert ts_score.main([str(path)]) == 0
    output = capsys.readouterr().out
    assert "PASS" in output and "frames 3" in output


def test_ts_score_values():
    result = ts_score.score(np.array([0.0] * 19 + [10.0]))
    assert result["p95_ps"] == 0.0
    assert result["rms_ps"] == pytest.approx(np.sqrt(100 / 20) * 15.65)
    result = ts_score.score(np.arange(1, 21, dtype=float))
    assert result["p95_ps"] == pytest.approx(19 * 15.65)


def test_ts_score_rms_miss(tmp_path):
    path = write_csv(tmp_path, "".join(f"{n * 100},{n * 100 + 7}\n" for n in range(50)))
    assert ts_score.main([str(path), "--check", "rms"]) == 1
    assert ts_score.main([str(path), "--check", "p95"]) == 0


def test_ts_score_p95_miss(tmp_path):
    rows = [f"{n},{n}" for n in range(90)] + [f"{n},{n + 30}" for n in range(10)]
    path = write_csv(tmp_path, "\n".join(rows) + "\n")
    assert ts_score.main([str(path), "--check", "p95"]) == 1


def test_ts_score_wrap(tmp_path):
    path = write_csv(tmp_path, f"{(1 << 40) - 2},1\n5,{(1 << 40) - 1}\n")
    errors = ts_score.read_errors(path)
    assert list(errors) == [3, -6]


def test_ts_score_fractional_true_time(tmp_path):
    path = write_csv(tmp_path, "100.25,100\n0x10,16\n")
    assert list(ts_score.read_errors(path)) == [-0.25, 0]


@pytest.mark.parametrize("text", ["", "true,reported\n", "1,2\n3\n", "1,2\nfoo,bar\n",
                                  "1,2,3\n", "1,nan\n", f"1,{1 << 40}\n"])
def test_ts_score_rejects(tmp_path, text):
    assert ts_score.main([str(write_csv(tmp_path, text))]) == 1


def test_ts_score_missing_file(tmp_path):
    assert ts_score.main([str(tmp_path / "none.csv")]) == 1


def test_ts_score_frame_count(tmp_path):
    path = write_csv(tmp_path, "1,1\n2,2\n")
    assert ts_score.main([str(path), "--frames", "2"]) == 0
    assert ts_score.main([str(path), "--frames", "300"]) == 1


# ------------------------------------------------------------------------------
# ber_float
# ------------------------------------------------------------------------------
def test_ber_crossing():
    points = [(0.0, 1e-1), (1.0, 1e-2), (2.0, 1e-4)]
    assert ber_float.crossing(points, 1e-3) == pytest.approx(1.5)
    assert ber_float.crossing(points[:2], 1e-3) is None


def test_ber_frame_clean_and_noisy():
    errors, bits, header_failed = ber_float.run_frame(3, 100, 16, 40.0, [1, 2], 1)
    assert (errors, bits, header_failed) == (0, 800, False)
    errors, bits, _ = ber_float.run_frame(3, 100, 16, -5.0, [1, 3], 1)
    assert errors > 50


def test_gen_tx_vectors_flags_dac_floor(tmp_path):
    # Seed 629 is one of the rate-5 frames that the DAC error floor breaks
    out = generate(tmp_path, "--rate", "5", "--mhr", "0", "--len", "1500", "--nrep", "16",
                   "--lane", "0", "--seed", "629")
    _, info = read_frame(out / "frame.txt")
    assert info["model_decode"] == "0"


# ------------------------------------------------------------------------------
# fp_quantized_cases
# ------------------------------------------------------------------------------
@pytest.mark.parametrize("case", ["fp_quantized", "fp_weak_first", "fp_deep_first", "fp_low_level",
                                  "fp_mid_floor"])
def test_fp_case_file_matches_its_generator(tmp_path, case):
    committed = SCRIPTS.parent / "tests" / "cases" / case / "frames.txt"
    header = committed.read_text().splitlines()[0]
    argv = header.split("fp_quantized_cases.py", 1)[1].split()
    out = tmp_path / "frames.txt"
    subprocess.run([sys.executable, str(SCRIPTS / "fp_quantized_cases.py")] + argv
                   + ["--out", str(out)], check=True, cwd=SCRIPTS.parents[1])
    assert out.read_text() == committed.read_text()


fp_cases = load_script("fp_quantized_cases")
MENDED = dict(gate=3584, step=1152)
CASE_B = (0.884083, 0.586705, 0.540560, (0, 0))


def mended_rule(n_cir=8):
    return fp_cases.Rule(40, n_cir=n_cir, **MENDED)


def search_frame(mags, tau, rule):
    """Offset of the local maximum found from the plateau point, None when none is found."""
    peak_bin, ext = fp_cases.window(mags)
    noise = int(mags[:128].sum()) >> 7
    k = fp_cases.search(ext, noise, 64, 64, rule, fp_cases.spread(mags))
    return None if k is None else peak_bin - fp_cases.WINDOW + k - tau


def test_fp_spread_formula():
    mags = np.full(1024, 7, dtype=np.int64)
    mags[0:128:2] = 307
    mags[128:] = 90000
    assert fp_cases.spread(mags) == (127 * 300) >> 7


@pytest.mark.parametrize("dc_shift", [(0, 0), (1, -1), (-1, 1)])
def test_fp_spread_ignores_dc_estimate(dc_shift):
    mags, _ = fp_cases.estimate(0.3, 1.0, 1.0, dc_shift)
    assert int(mags[:128].sum()) >> 7 > 0
    assert fp_cases.spread(mags) == 0


@pytest.mark.parametrize("n_cir", [2, 8, 16])
def test_fp_gate_opens_on_noise_only(n_cir):
    rng = np.random.default_rng(5)
    rule = mended_rule(n_cir)
    clean, _ = fp_cases.estimate(0.4, 2.0, 1.3, (1, 0), n_cir=n_cir)
    noisy, _ = fp_cases.estimate(0.4, 2.0, 1.3, (1, 0), noise_var=fp_cases.noise_var(1.3, 20.0),
                                 rng=rng, n_cir=n_cir)
    assert not rule.is_open(fp_cases.spread(clean))
    assert rule.is_open(fp_cases.spread(noisy))


def test_fp_floor_shape():
    rule = mended_rule(8)
    for peak in (1000, 40960 * 8, 10 ** 6):
        assert rule.floor(peak, 0) == 1152 * 8
        assert rule.floor(peak, 169) == 1152 * 8
        assert rule.floor(peak, 170) == 0
    assert mended_rule(64).floor(10 ** 6, 478) == 1152 * 64
    assert mended_rule(64).floor(10 ** 6, 479) == 0
    assert fp_cases.Rule(6).floor(64000, 10 ** 6) == 1000


def test_fp_case_b_on_the_path():
    delay, phase, gain, dc_shift = CASE_B
    mags, tau = fp_cases.estimate(delay, phase, gain, dc_shift)
    assert search_frame(mags, tau, fp_cases.Rule(6)) < -1.5
    assert abs(search_frame(mags, tau, mended_rule())) <= 1.5


def test_fp_tied_leading_edge_on_the_path():
    mags, tau = fp_cases.estimate(0.969977, 1.828343, 1.144568, (-1, 0))
    assert search_frame(mags, tau, fp_cases.Rule(6)) < -1.5
    assert abs(search_frame(mags, tau, mended_rule())) <= 1.5


def test_fp_deep_first_path_with_gate_open():
    rng = np.random.default_rng(1)
    ahead = 10.0 / fp_cases.channel.SAMPLE_NS
    found = {"old": 0, "mended": 0, "noise": 0}
    for _ in range(12):
        mags, tau = fp_cases.weak_frame(rng, 1.16, 1.52, 34.0, ahead, 20.0)
        for name, rule in (("old", fp_cases.Rule(6)), ("mended", mended_rule()),
                           ("noise", fp_cases.Rule(40))):
            offset = search_frame(mags, tau, rule)
            found[name] += offset is not None and abs(offset) <= 1.5
    assert found["mended"] == found["noise"] == 12
    assert found["old"] < 12


def test_fp_strict_climb_passes_equal_bins():
    ext = np.zeros(fp_cases.WINDOW + 2, dtype=np.int64)
    ext[100:104] = (50, 50, 80, 40)
    ext[fp_cases.WINDOW] = 900
    assert fp_cases.climb(ext, 99) == 100
    assert fp_cases.climb(ext, 99, strict=True) == 102


def test_fp_strict_climb_stops_at_the_peak_slot():
    ext = np.zeros(fp_cases.WINDOW + 2, dtype=np.int64)
    ext[fp_cases.WINDOW - 2:] = (300, 900, 900, 900)
    assert fp_cases.climb(ext, fp_cases.WINDOW - 3, strict=True) == fp_cases.WINDOW
    assert fp_cases.climb(ext, fp_cases.WINDOW - 3) == fp_cases.WINDOW - 1


def test_fp_graded_floor_shape():
    rule = fp_cases.Rule(40, gate=1024, step=1152, n_cir=8, grades=[(3584, 512)])
    assert rule.floor(10 ** 6, 90) == 1152 * 8
    assert rule.floor(10 ** 6, 91) == 512 * 8
    assert rule.floor(10 ** 6, 169) == 512 * 8
    assert rule.floor(10 ** 6, 170) == 0
    assert not rule.is_open(169)
    assert rule.is_open(170)


@pytest.mark.parametrize("strict", [False, True])
def test_fp_timestamp_of_a_noise_free_path(strict):
    rng = np.random.default_rng(7)
    rule = fp_cases.Rule(40, gate=3584, step=512, strict=strict)
    for _ in range(20):
        delay, phase, gain, dc_shift = fp_cases.random_frame(rng, 1.16, 1.52)
        mags, tau = fp_cases.estimate(delay, phase, gain, dc_shift)
        peak_bin, ext = fp_cases.window(mags)
        k = fp_cases.search(ext, int(mags[:128].sum()) >> 7, 64, 64, rule, fp_cases.spread(mags))
        error = 64.0 * (fp_cases.timed(ext, k) - (tau - (peak_bin - fp_cases.WINDOW)))
        assert abs(error) < 8.0


def test_fp_graded_floor_keeps_the_tied_leading_edge():
    rule = fp_cases.Rule(40, gate=256, step=1152, grades=[(3584, 512)])
    mags, tau = fp_cases.estimate(0.969977, 1.828343, 1.144568, (-1, 0))
    assert abs(search_frame(mags, tau, rule)) <= 1.5
    mags, tau = fp_cases.estimate(*CASE_B)
    assert abs(search_frame(mags, tau, rule)) <= 1.5


def test_fp_graded_floor_finds_deep_first_paths_at_30_db():
    rng = np.random.default_rng(3)
    ahead = 10.0 / fp_cases.channel.SAMPLE_NS
    graded = fp_cases.Rule(40, gate=256, step=1152, grades=[(3584, 512)])
    found = {"mended": 0, "graded": 0, "noise": 0}
    for _ in range(16):
        mags, tau = fp_cases.weak_frame(rng, 1.16, 1.52, 34.0, ahead, 30.0)
        for name, rule in (("mended", mended_rule()), ("graded", graded),
                           ("noise", fp_cases.Rule(40))):
            offset = search_frame(mags, tau, rule)
            found[name] += offset is not None and abs(offset) <= 1.5
    assert found["graded"] == found["noise"] == 16
    assert found["mended"] <= 4


def test_fp_climb_comparison_counts_a_flat_top():
    ext = np.zeros(fp_cases.WINDOW + 2, dtype=np.int64)
    ext[107:114] = (100, 600, 1500, 2000, 2000, 1500, 600)
    ext[fp_cases.WINDOW - 1:] = (50000, 90000, 40000)
    rule = fp_cases.Rule(40, gate=3584, step=128, n_cir=8)
    climbs = fp_cases.ClimbComparison()
    climbs.add(ext, 0, 64, 64, rule, 0, 110.5)
    assert not rule.strict
    assert (climbs.frames, climbs.moved, climbs.far) == (1, 1, 0)
    assert climbs.errors[False] < 64 and climbs.errors[True] < 64
