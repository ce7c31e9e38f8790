# ==============================================================================
# test_rx_acquire.py : float receiver acquisition and the BER scripts
# ==============================================================================

import csv
import importlib.util
from pathlib import Path

import numpy as np
import pytest

from mub_model import framing, transmit
from mub_model.channel import add_noise, analog_receive, apply_taps, three_tap_channel
from mub_model.rx_float import (PEAK_BIN, Finger, PilotTracker, acquire, receive,
                                receive_frame)

SCRIPTS = Path(__file__).resolve().parents[2] / "scripts"
LEAD = 5000


def load_script(name):
    spec = importlib.util.spec_from_file_location(name, SCRIPTS / f"{name}.py")
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    return module


ber_float = load_script("ber_float")
ber_compare = load_script("ber_compare")
ber_frames = load_script("ber_frames")


def received_frame(rate, length, seed, noise_var=0.0, step=0.0, taps=None):
    rng = np.random.default_rng(seed)
    payload = rng.integers(0, 256, length, dtype=np.uint8).tobytes()
    frame = transmit(rate, b"", payload, 16)
    padded = np.concatenate([np.zeros(LEAD), frame.samples, np.zeros(LEAD)])
    taps = taps if taps is not None else three_tap_channel(rng)
    samples = apply_taps(padded, taps)
    if noise_var:
        samples = add_noise(samples, noise_var, rng)
    samples = samples * np.exp(1j * step * np.arange(len(samples)))
    return frame, samples, taps


# ------------------------------------------------------------------------------
# Acquisition and estimate
# ------------------------------------------------------------------------------
def test_acquire_single_path():
    gain = 0.8 * np.exp(0.7j)
    frame, samples, _ = received_frame(3, 50, 1, noise_var=20.0, taps=[Finger(7, gain)])
    acquisition = acquire(samples)
    assert acquisition.sfd_pair == 2 + 16

    # either sample of the held chip can be the peak
    late = acquisition.sfd_reference - (LEAD + 7 + frame.sfd_offset)
    assert late in (0, 1)
    path = [PEAK_BIN - late, PEAK_BIN - late + 1]
    assert np.all(np.abs(acquisition.estimate[path] - gain) < 0.05)
    others = np.delete(np.abs(acquisition.estimate), path)
    assert others.max() < 0.05


def test_acquire_three_taps_and_carrier():
    step = 1.5e-4
    frame, samples, taps = received_frame(4, 50, 2, noise_var=20.0, step=step)
    acquisition = acquire(samples)
    assert acquisition.carrier_step == pytest.approx(step, abs=2e-6)
    found = {finger.delay + acquisition.sfd_reference - LEAD - frame.sfd_offset
             for finger in acquisition.fingers}
    for tap in taps:
        assert {tap.delay, tap.delay + 1} <= found


def test_acquire_noise_only():
    rng = np.random.default_rng(3)
    noise = add_noise(np.zeros(80000), 100.0, rng)
    result, acquisition = receive_frame(noise)
    if acquisition is not None:
        assert not (result.header_valid and result.hcs_ok)


def test_acquire_too_short():
    assert acquire(np.zeros(2048 * 10)) is None


# ------------------------------------------------------------------------------
# Pilot tracking and decoding
# ------------------------------------------------------------------------------
def test_pilot_tracker_removes_phase_and_amplitude():
    frame, samples, _ = received_frame(4, 1500, 4, taps=[Finger(0, 1.0)])
    start = LEAD + frame.sfd_offset
    rotated = 0.6 * np.exp(1.0j) * samples
    tracker = PilotTracker()
    result = receive(rotated, start, [Finger(0, 1.0)], tracker=tracker)
    assert result.crc_ok and result.payload == frame.payload
    assert tracker.phase == pytest.approx(1.0, abs=1e-4)
    assert tracker.frequency == pytest.approx(0.0, abs=1e-5)
    assert tracker.amplitude == pytest.approx(0.6, rel=1e-4)


@pytest.mark.parametrize("rate", [0, 3, 4, 5])
def test_receive_frame_clean(rate):
    frame, samples, _ = received_frame(rate, 300, 10 + rate, step=-8e-5)
    result, _ = receive_frame(samples)
    assert result.header_valid and result.hcs_ok and result.crc_ok
    assert (result.rate, result.payload_len) == (rate, 300)
    assert result.payload == frame.payload


def test_receive_frame_noisy():
    frame, samples, _ = received_frame(4, 400, 20, noise_var=25.0)
    result, _ = receive_frame(samples)
    assert result.crc_ok and result.payload == frame.payload


# ------------------------------------------------------------------------------
# Scripts on recorded frames
# ------------------------------------------------------------------------------
def write_record(folder, rate, ebn0_db, frames, rtl_errors, seed, ppm_a=0.0, ppm_b=0.0,
                 flags=2):
    """A record folder as tb_targets writes it, from synthetic frames.

    With clock offsets the frames pass the analog path with the drift and
    carrier offset of a carrier ratio of 8.
    """
    folder.mkdir()
    rng = np.random.default_rng(seed)
    payload = rng.integers(0, 256, 500, dtype=np.uint8).tobytes()
    frame = transmit(rate, b"", payload, 16)
    (folder / "payload.hex").write_text("".join(f"{octet:02x}\n" for octet in payload))
    start = LEAD + frame.sfd_offset + framing.BLOCK_SAMPLES * frame.n_header
    bits_per_block = 192 if rate == 3 else 384
    drift = (ppm_b - ppm_a) * 1e-6
    rows = []
    for index in range(frames):
        padded = np.concatenate([np.zeros(LEAD), frame.samples, np.zeros(LEAD)])
        if ppm_a == ppm_b:
            clean = apply_taps(padded, three_tap_channel(rng))
        else:
            clean = analog_receive(padded, three_tap_channel(rng), drift=drift,
                                   step=2.0 * np.pi * 8.0 * (ppm_a - ppm_b) * 1e-6)
        power = float(np.mean(np.abs(clean[start:start + 4096 * frame.n_payload]) ** 2))
        noise_var = power * 4096 / bits_per_block / 10.0 ** (ebn0_db / 10.0)
        samples = np.round(add_noise(clean, noise_var, rng))
        times = 6400 + 64 * np.arange(len(samples))
        lines = np.stack([times, samples.real, samples.imag], axis=1).astype(np.int64)
        np.savetxt(folder / f"frame_{index}.adc", lines, fmt="%d")
        rows.append([index, "qpsk" if rate == 3 else "16qam", rate, 16, f"{ebn0_db:.2f}", 500,
                     4000, rtl_errors, 0, flags, noise_var, power, 0.0, 0.0, 25.0,
                     f"frame_{index}.adc", "payload.hex", ppm_a, ppm_b, 8.0, 1])
    with (folder / "frames.csv").open("w", newline="") as handle:
        writer = csv.writer(handle)
        writer.writerow(["frame", "mapping", "rate", "n_rep", "ebn0_db", "octets", "bits",
                         "rtl_errors", "rtl_lost", "flags", "noise_var", "power", "gain_db",
                         "gain_change_time", "first_delay_ns", "adc_file", "payload_file",
                         "ppm_a", "ppm_b", "carrier_ratio", "model_decode"])
        writer.writerows(rows)


def test_ber_float_check_decides(tmp_path):
    write_record(tmp_path / "run", 3, 5.0, 2, 0, seed=30)
    folder = str(tmp_path / "run")
    assert ber_float.main(["--records", folder, "--check"]) == 0
    rows = list(csv.DictReader((tmp_path / "run" / "float.csv").open()))
    assert len(rows) == 2
    assert all(int(row["margin_errors"]) >= int(row["float_errors"]) for row in rows)
    assert sum(int(row["margin_errors"]) for row in rows) >= 20

    # an RTL with more errors than the float receiver at the raised noise fails
    frames = (tmp_path / "run" / "frames.csv").read_text().replace(",4000,0,", ",4000,3000,")
    (tmp_path / "run" / "frames.csv").write_text(frames)
    assert ber_float.main(["--records", folder, "--check"]) == 1


def test_ber_float_drift_record(tmp_path):
    write_record(tmp_path / "run", 4, 14.0, 1, 0, seed=33, ppm_a=20.0, ppm_b=-20.0)
    assert ber_float.main(["--records", str(tmp_path / "run"), "--no-margin"]) == 0
    row = next(csv.DictReader((tmp_path / "run" / "float.csv").open()))
    assert float(row["drift_ppm"]) == pytest.approx(-40.0, abs=0.1)
    assert row["float_lost"] == "0" and int(row["float_errors"]) < 40
    assert row["margin_errors"] == ""
    assert ber_float.main(["--records", str(tmp_path / "run"), "--no-margin", "--check"]) == 1


def test_ber_float_check_needs_errors(tmp_path):
    write_record(tmp_path / "run", 3, 30.0, 1, 0, seed=31)
    assert ber_float.main(["--records", str(tmp_path / "run"), "--check"]) == 1


def test_ber_float_bad_record(tmp_path):
    write_record(tmp_path / "run", 3, 10.0, 1, 0, seed=32)
    lines = (tmp_path / "run" / "frame_0.adc").read_text().splitlines()
    (tmp_path / "run" / "frame_0.adc").write_text("\n".join(lines[:100] + lines[101:]) + "\n")
    assert ber_float.main(["--records", str(tmp_path / "run")]) == 1
    assert ber_float.main(["--records", str(tmp_path / "missing")]) == 1


def test_ber_frames_flags_rtl_only_failure(tmp_path, capsys):
    folder = tmp_path / "run"
    write_record(folder, 4, 25.0, 2, 0, seed=34, flags=0)
    assert ber_float.main(["--records", str(folder), "--no-margin"]) == 0
    assert ber_frames.main([str(folder / "float.csv")]) == 0

    # frame 1 as a CRC failure of the RTL with two wrong bits
    frames = (folder / "frames.csv").read_text().splitlines()
    frames[2] = frames[2].replace(",4000,0,0,0,", ",4000,2,0,2,")
    (folder / "frames.csv").write_text("\n".join(frames) + "\n")
    payload = bytearray(int(octet, 16) for octet in (folder / "payload.hex").read_text().split())
    payload[10] ^= 0x81
    (folder / "delivered_1.hex").write_text("".join(f"{octet:02x}\n" for octet in payload))
    assert ber_float.main(["--records", str(folder), "--no-margin"]) == 0
    capsys.readouterr()
    assert ber_frames.main([str(folder / "float.csv")]) == 1
    text = capsys.readouterr().out
    assert "RTL wrong at payload bits [80, 87]" in text
    assert "RTL only 1" in text


def test_ber_frames_bad_input(tmp_path):
    assert ber_frames.main([str(tmp_path / "missing.csv")]) == 1
    (tmp_path / "float.csv").write_text("frame,rtl_crc_ok\n0,x\n")
    assert ber_frames.main([str(tmp_path / "float.csv")]) == 1


# ------------------------------------------------------------------------------
# Comparison of the curves
# ------------------------------------------------------------------------------
def write_results(path, curves, ppm_a=0, ppm_b=0):
    """float.csv of ten frames of 100,000 bits per point, all errors in the first."""
    with path.open("w", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=ber_float.OUTPUT_FIELDS)
        writer.writeheader()
        for (mapping, ebn0), (rtl, flt) in curves.items():
            for frame in range(10):
                first = frame == 0
                writer.writerow({"frame": frame, "mapping": mapping, "ebn0_db": ebn0,
                                 "ppm_a": ppm_a, "ppm_b": ppm_b,
                                 "bits": 100000, "rtl_errors": rtl if first else 0,
                                 "rtl_lost": 0, "float_errors": flt if first else 0,
                                 "float_lost": 0, "margin_db": "0.50",
                                 "margin_errors": 2 * flt if first else 0, "margin_lost": 0,
                                 "sfd_pair": 18, "carrier_step": "0", "gain_settled": 1})


def test_ber_compare_crossing():
    assert ber_compare.crossing([(0.0, 1e-1), (1.0, 1e-2), (2.0, 1e-4)]) == pytest.approx(1.5)
    assert ber_compare.crossing([(0.0, 1e-1), (1.0, 1e-2)]) is None


# The float receiver falls a decade per 0.5 dB and crosses 1e-3 at 0.5 dB.
# The RTL's curve is the same, later by 0.25 dB per shift step.
@pytest.mark.parametrize("shift, expected", [(0, 0), (1, 0), (3, 1)])
def test_ber_compare_margin(tmp_path, shift, expected):
    curves = {}
    for mapping in ("qpsk", "16qam"):
        for index in range(9):
            errors = [round(1e4 * 10.0 ** (-(index - lag) / 2.0)) for lag in (shift, 0)]
            curves[(mapping, f"{0.25 * index:.2f}")] = tuple(errors)
    write_results(tmp_path / "float.csv", curves)
    assert ber_compare.main([str(tmp_path / "float.csv")]) == expected


def test_ber_compare_offset_conditions(tmp_path):
    curves = {}
    for index in range(9):
        errors = [round(1e4 * 10.0 ** (-(index - lag) / 2.0)) for lag in (3, 0)]
        curves[("qpsk", f"{0.25 * index:.2f}")] = tuple(errors)
    write_results(tmp_path / "float.csv", curves, ppm_a=20, ppm_b=-20)
    assert ber_compare.main([str(tmp_path / "float.csv")]) == 1
    assert ber_compare.main([str(tmp_path / "float.csv"), "--conditions", "qpsk:-20:20"]) == 1
    assert ber_compare.main([str(tmp_path / "float.csv"), "--conditions", "qpsk:20:-20"]) == 1

    # the same curves at the limit's side of 0.5 dB pass
    curves = {key: (flt, flt) for key, (_, flt) in curves.items()}
    write_results(tmp_path / "float.csv", curves, ppm_a=20, ppm_b=-20)
    assert ber_compare.main([str(tmp_path / "float.csv"), "--conditions", "qpsk:20:-20"]) == 0


def test_ber_compare_missing_mapping(tmp_path):
    curves = {("qpsk", f"{0.25 * index:.2f}"): (10 ** (4 - index), 10 ** (4 - index))
              for index in range(5)}
    write_results(tmp_path / "float.csv", curves)
    assert ber_compare.main([str(tmp_path / "float.csv")]) == 1
