# ==============================================================================
# test_sts_vectors.py : STS vector writer
# ==============================================================================

import importlib.util
from pathlib import Path

import numpy as np
import pytest
from cryptography.hazmat.primitives.ciphers import Cipher, algorithms, modes

from mub_model import sts
from mub_model.tx import transmit_sts

SCRIPTS = Path(__file__).resolve().parents[2] / "scripts"
spec = importlib.util.spec_from_file_location("sts_model_vectors",
                                              SCRIPTS / "sts_model_vectors.py")
sts_model_vectors = importlib.util.module_from_spec(spec)
spec.loader.exec_module(sts_model_vectors)


def read_frame(path):
    return dict(line.split("=", 1) for line in path.read_text().splitlines())


def ecb(key, data):
    encryptor = Cipher(algorithms.AES(key), modes.ECB()).encryptor()
    return encryptor.update(data) + encryptor.finalize()


def test_tx_files(tmp_path):
    key = "000102030405060708090a0b0c0d0e0f"
    v = "0123456789abcdef00112233ffffffb8"
    assert sts_model_vectors.main(["tx", "--key", key, "--v", v, "--seg", "2", "--nrep", "20",
                                   "--lane", "1", "--out", str(tmp_path)]) == 0
    assert (tmp_path / "packet.txt").read_text() == ""
    info = read_frame(tmp_path / "frame.txt")
    frame = transmit_sts(bytes.fromhex(key), int(v, 16), 20, 4)
    assert int(info["samples"]) == frame.num_samples == 2048 * 28 + 4 * 5120
    assert int(info["sfd_offset"]) == 2048 * 28
    assert (info["n_seg"], info["sts_seg"], info["lane"]) == ("4", "2", "1")
    assert [info[f"key{i}"] for i in range(4)] == ["0x00010203", "0x04050607", "0x08090a0b",
                                                    "0x0c0d0e0f"]
    assert info["v3"] == "0xffffffb8" and info["next_v3"] == "0xfffffff8"
    assert info["next_v2"] == info["v2"] == "0x00112233"

    dac = np.loadtxt(tmp_path / "dac.txt", dtype=np.int64)
    assert np.array_equal(dac, frame.iq)


def test_aes_file_against_library(tmp_path):
    assert sts_model_vectors.main(["aes", "--count", "20", "--seed", "9",
                                   "--out", str(tmp_path)]) == 0
    lines = (tmp_path / "aes.hex").read_text().splitlines()
    assert len(lines) == 20
    for line in lines:
        key, block, cipher = (bytes.fromhex(field) for field in line.split())
        assert ecb(key, block) == cipher


def test_chip_files_back_to_back(tmp_path):
    key = "2b7e151628aed2a6abf7158809cf4f3c"
    v = "0000000000000000000000ab000000f0"
    assert sts_model_vectors.main(["chips", "--key", key, "--v", v, "--seg", "0",
                                   "--frames", "2", "--out", str(tmp_path)]) == 0
    assert (tmp_path / "frame.hex").read_text().split() == [key, v, "0"]
    blocks = (tmp_path / "blocks.hex").read_text().splitlines()
    bits = [int(b) for b in (tmp_path / "chips.bin").read_text().split()]
    assert len(blocks) == 32 and len(bits) == 4096

    counters = [(0xAB << 32) | (0xF0 + j) for j in range(32)]
    for j, line in enumerate(blocks):
        counter, cipher = (bytes.fromhex(field) for field in line.split())
        assert counter == counters[j].to_bytes(16, "big")
        assert cipher == ecb(bytes.fromhex(key), counter)
        expected = [(byte >> (7 - i)) & 1 for byte in cipher for i in range(8)]
        assert bits[128 * j:128 * (j + 1)] == expected, j


def test_rx_record_and_result(tmp_path):
    assert sts_model_vectors.main(["rx", "--seg", "1", "--delay", "2.5", "--snr", "5",
                                   "--thresh", "160", "--seed", "3", "--out",
                                   str(tmp_path)]) == 0
    info = read_frame(tmp_path / "frame.txt")
    samples = np.loadtxt(tmp_path / "samples.txt", dtype=np.int64)
    assert np.max(np.abs(samples)) <= 128 and not np.any(samples % 4)
    assert len(samples) == 64 + 2048 * 24 + 2 * 5120 + 2 + 64
    sfd_index = int(info["sfd_idx"]) - int(info["first_idx"])
    assert sfd_index == 64 + 2048 * 24 + 2

    # correlation recomputed from the written samples and the register words
    key = b"".join(int(info[f"key{i}"], 16).to_bytes(4, "big") for i in range(4))
    v = int("".join(info[f"v{i}"][2:] for i in range(4)), 16)
    chips = sts.chips(key, v, 2)
    corr = np.loadtxt(tmp_path / "corr.txt", dtype=np.int64)
    assert list(corr[:, 0]) == list(range(-56, 8))
    parity_sums = [0, 0]
    for segment in range(2):
        for parity in (0, 1):
            start = sfd_index + 1024 + 5120 * segment - 56 + parity
            pairs = samples[start:start + 4158:2] + samples[start + 1:start + 4159:2]
            parity_sums[parity] += int(np.sum(pairs ** 2))
    energy = max(parity_sums)
    for lag in (-56, 0, 1, 7):
        total = 0
        for segment in range(2):
            x = sfd_index + 1024 + 5120 * segment
            for n in range(2048):
                pair = samples[x + 2 * n + lag] + samples[x + 2 * n + 1 + lag]
                total += chips[2048 * segment + n] * (pair[0] + 1j * pair[1])
        row = corr[lag + 56]
        assert (row[1], row[2]) == (total.real, total.imag)
        assert row[3] == row[1] ** 2 + row[2] ** 2

    result = dict(line.split("=") for line in (tmp_path / "result.txt").read_text().split())
    assert result["found"] == "1"
    assert int(result["energy"]) == energy
    # path at 2.5 samples, peak half a sample later, SFD index on sample 2
    offset = int(result["peak_lag"]) + int(result["delta"]) / 64
    assert abs(offset - 1.0) < 6 / 64
    assert int(result["ts_sts"]) == 64 * (sfd_index + int(result["peak_lag"])) + int(
        result["delta"]) - 32


def test_attack_frame(tmp_path):
    key = "2b7e151628aed2a6abf7158809cf4f3c"
    assert sts_model_vectors.main(["attack", "--key", key, "--v", "0" * 32, "--seg", "0",
                                   "--advance", "8", "--out", str(tmp_path)]) == 0
    info = read_frame(tmp_path / "frame.txt")
    frame = transmit_sts(bytes.fromhex(key), 0, 16, 1)
    sfd = frame.sfd_offset
    assert int(info["samples"]) == frame.num_samples + 8
    assert int(info["sfd_offset"]) == sfd and info["advance"] == "8"

    dac = np.loadtxt(tmp_path / "dac.txt", dtype=np.int64)
    expected = np.zeros_like(dac)
    expected[8:] = frame.iq
    expected[:sfd] += frame.iq[:sfd]
    assert np.array_equal(dac, expected)
    # the STS part carries the real frame alone
    assert np.array_equal(dac[sfd + 8:], frame.iq[sfd:])


def test_frames_after_the_first(tmp_path):
    key = "2b7e151628aed2a6abf7158809cf4f3c"
    v = "00000001000000020000000300000100"
    assert sts_model_vectors.main(["tx", "--key", key, "--v", v, "--seg", "1", "--after", "3",
                                   "--out", str(tmp_path)]) == 0
    info = read_frame(tmp_path / "frame.txt")
    assert (info["v0"], info["v3"], info["next_v3"]) == ("0x00000001", "0x00000160", "0x00000180")
    frame = transmit_sts(bytes.fromhex(key), int(v, 16) + 3 * 32, 16, 2)
    assert np.array_equal(np.loadtxt(tmp_path / "dac.txt", dtype=np.int64), frame.iq)


def spec_result(rows, energy, thresh, floor):
    """First path, peak, fraction and quality from the lag rows, by the unit description."""
    lags = [row[0] for row in rows]
    power = [row[1] ** 2 + row[2] ** 2 for row in rows]
    energy = max(energy, 1)
    over = [8 * p > thresh * energy and p >= max(power) >> floor for p in power]
    if not any(over):
        return None
    first = over.index(True)
    peak = next((i for i in range(first, 63) if power[i] >= power[i + 1]), 62)
    mag = [max(abs(re), abs(im)) + 3 * min(abs(re), abs(im)) // 8 for _, re, im, _ in rows]
    delta = 0
    if peak > 0:
        u = mag[peak + 1] - mag[peak - 1]
        w = mag[peak] - min(mag[peak - 1], mag[peak + 1])
        if w > 0:
            delta = (1 if u > 0 else -1 if u < 0 else 0) * min(32, (32 * abs(u) + w // 2) // w)

    def log2(x):
        e = x.bit_length() - 1
        return 8 * e + (8 * x >> e) - 8

    quality = min(255, max(0, log2(power[peak]) - log2(energy)))
    return lags[first], lags[peak], delta, quality


@pytest.mark.parametrize("seed,snr,seg", [(1, None, 0), (2, 0.0, 1), (3, -10.0, 2), (4, 20.0, 0)])
def test_rx_result_against_unit_description(tmp_path, seed, snr, seg):
    argv = ["rx", "--seg", str(seg), "--delay", str(1.0 + seed * 0.37), "--seed", str(seed),
            "--out", str(tmp_path)]
    if snr is not None:
        argv += ["--snr", str(snr)]
    assert sts_model_vectors.main(argv) == 0
    rows = [tuple(int(x) for x in line.split())
            for line in (tmp_path / "corr.txt").read_text().splitlines()]
    result = dict(line.split("=") for line in (tmp_path / "result.txt").read_text().split())
    expected = spec_result(rows, int(result["energy"]), 128, 4)
    assert expected is not None and result["found"] == "1"
    assert (int(result["first_lag"]), int(result["peak_lag"]), int(result["delta"]),
            int(result["quality"])) == expected


@pytest.mark.parametrize("form", ["pairs", "gap"])
def test_attack_field(tmp_path, form):
    key = "2b7e151628aed2a6abf7158809cf4f3c"
    assert sts_model_vectors.main(["attack", "--key", key, "--v", "0" * 32, "--seg", "1",
                                   "--advance", "55", "--copy-level", "0.5", "--field", form,
                                   "--out", str(tmp_path)]) == 0
    info = read_frame(tmp_path / "frame.txt")
    assert info["field"] == form and info["advance"] == "55"
    frame = transmit_sts(bytes.fromhex(key), 0, 16, 2)
    dac = np.loadtxt(tmp_path / "dac.txt", dtype=np.int64)
    sfd = frame.sfd_offset
    assert not dac[:, 1].any()
    # the frame's preamble and SFD from sample 55, the half-level copy from 0
    copy = np.concatenate([frame.iq[55:sfd, 0] // 2, np.zeros(55, dtype=np.int64)])
    assert np.array_equal(dac[55:55 + sfd, 0], frame.iq[:sfd, 0] + copy)
    for segment in range(2):
        x = 55 + frame.chip_start(segment)
        pairs = dac[x:x + 4096:2, 0] + dac[x + 1:x + 4096:2, 0]
        if form == "pairs":
            assert not pairs.any() and set(np.abs(dac[x:x + 4096, 0])) == {10}
            assert not dac[x - 56:x, 0].any()
        else:
            assert not dac[x:x + 4096, 0].any()
            assert set(np.abs(dac[x - 56:x, 0])) == {10}
