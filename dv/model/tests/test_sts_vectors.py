# ==============================================================================
# test_sts_vectors.py : STS vector writer
# ==============================================================================

import importlib.util
from pathlib import Path

import numpy as np
from cryptography.hazmat.primitives.ciphers import Cipher, algorithms, modes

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
    v = "0123456789abcdef00112233fffffff8"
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
    assert info["v3"] == "0xfffffff8" and info["next_v3"] == "0x00000038"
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
    v = "000000000000000000000000fffffff0"
    assert sts_model_vectors.main(["chips", "--key", key, "--v", v, "--seg", "0",
                                   "--frames", "2", "--out", str(tmp_path)]) == 0
    assert (tmp_path / "frame.hex").read_text().split() == [key, v, "0"]
    blocks = (tmp_path / "blocks.hex").read_text().splitlines()
    bits = [int(b) for b in (tmp_path / "chips.bin").read_text().split()]
    assert len(blocks) == 32 and len(bits) == 4096

    counters = [0xFFFFFFF0 + j if j < 16 else j - 16 for j in range(32)]
    for j, line in enumerate(blocks):
        counter, cipher = (bytes.fromhex(field) for field in line.split())
        assert counter == counters[j].to_bytes(16, "big")
        assert cipher == ecb(bytes.fromhex(key), counter)
        expected = [(byte >> (7 - i)) & 1 for byte in cipher for i in range(8)]
        assert bits[128 * j:128 * (j + 1)] == expected, j
