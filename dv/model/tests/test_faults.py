# ==============================================================================
# test_faults.py : frames with invalid headers or failing checks
# ==============================================================================

import importlib.util
import sys
from pathlib import Path

import numpy as np
import pytest

from mub_model import framing, transmit
from mub_model.faults import transmit_faulty
from mub_model.rx_float import Finger, receive


def packet(seed, mhr_len, payload_len):
    rng = np.random.default_rng(seed)
    data = rng.integers(0, 256, mhr_len + payload_len, dtype=np.uint8).tobytes()
    return data[:mhr_len], data[mhr_len:]


def decode(frame):
    return receive(frame.samples, frame.sfd_offset, [Finger(0, 1.0)])


# ------------------------------------------------------------------------------
# No fault gives the normal frame
# ------------------------------------------------------------------------------
@pytest.mark.parametrize("rate,mhr_len,payload_len", [(0, 0, 0), (3, 2, 12), (5, 16, 40)])
def test_no_fault_matches_transmit(rate, mhr_len, payload_len):
    mhr, payload = packet(rate, mhr_len, payload_len)
    normal = transmit(rate, mhr, payload, 16)
    faulty = transmit_faulty(rate, mhr, payload, 16)
    assert np.array_equal(normal.iq, faulty.iq)
    assert faulty.hcs == normal.hcs and faulty.crc32 == normal.crc32


# ------------------------------------------------------------------------------
# Each fault as the receiver model sees it
# ------------------------------------------------------------------------------
@pytest.mark.parametrize("rate", [6, 7])
def test_invalid_rate_has_good_hcs(rate):
    mhr, payload = packet(1, 2, 20)
    frame = transmit_faulty(rate, mhr, payload, 16)
    result = decode(frame)
    assert (result.rate, result.mhr_len, result.payload_len) == (rate, 2, 20)
    assert not result.header_valid
    assert frame.hcs == framing.hcs(framing.phy_header(rate, 2, 20), mhr)


def test_long_mac_header_is_sent_whole():
    mhr, payload = packet(2, 20, 8)
    frame = transmit_faulty(3, mhr, payload, 16)
    assert frame.n_header == 1 + -(-(8 * 20 + 16) // 24)
    assert decode(frame).mhr_len == 20
    assert frame.hcs == framing.hcs(frame.header_value, mhr)


def test_payload_field_over_limit():
    mhr, payload = packet(3, 2, 8)
    frame = transmit_faulty(2, mhr, payload, 16, payload_field=1501)
    result = decode(frame)
    assert result.payload_len == 1501 and not result.header_valid
    assert frame.n_payload == framing.payload_blocks(8, 96)


def test_wrong_hcs_and_crc():
    mhr, payload = packet(4, 2, 30)
    good = transmit(3, mhr, payload, 16)
    bad_hcs = transmit_faulty(3, mhr, payload, 16, hcs_value=good.hcs ^ 0x0100)
    result = decode(bad_hcs)
    assert result.header_valid and not result.hcs_ok
    bad_crc = transmit_faulty(3, mhr, payload, 16, crc_value=good.crc32 ^ 0x0001_0000)
    result = decode(bad_crc)
    assert result.hcs_ok and not result.crc_ok and result.payload == payload


# ------------------------------------------------------------------------------
# Fault vector script
# ------------------------------------------------------------------------------
SCRIPTS = Path(__file__).resolve().parents[2] / "scripts"


def load_generator():
    sys.path.insert(0, str(SCRIPTS))
    spec = importlib.util.spec_from_file_location("gen_rx_fault_vectors",
                                                  SCRIPTS / "gen_rx_fault_vectors.py")
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    return module


def packet_octets(path):
    count = 0
    for line in path.read_text().splitlines():
        count += bin(int(line.split()[1], 16)).count("1")
    return count


def read_keys(path):
    return dict(line.split("=", 1) for line in path.read_text().splitlines() if line)


@pytest.mark.parametrize("fault,mhr_len,flags,octets", [
    ("rate6", 2, 4, 0), ("rate7", 2, 4, 0), ("mhr", 20, 4, 0), ("len", 2, 4, 0),
    ("hcs", 2, 1, 0), ("crc", 2, 2, 22), ("none", 2, 0, 22)])
def test_fault_script_outcome(tmp_path, fault, mhr_len, flags, octets):
    generator = load_generator()
    out = tmp_path / fault
    assert generator.main(["--fault", fault, "--rate", "3", "--mhr", str(mhr_len), "--len", "20",
                           "--nrep", "16", "--seed", "7", "--out", str(out)]) == 0
    keys = read_keys(out / "frame.txt")
    assert int(keys["expect_flags"]) == flags and int(keys["expect_octets"]) == octets
    dac = np.loadtxt(out / "dac.txt", dtype=np.int64).reshape(-1, 2)
    assert len(dac) == int(keys["samples"])
    assert packet_octets(out / "packet.txt") == mhr_len + 20
    assert int(keys["hdr_payload_len"]) == (1501 if fault == "len" else 20)
