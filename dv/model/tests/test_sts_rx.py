# ==============================================================================
# test_sts_rx.py : floating-point STS correlator, first path and check
# ==============================================================================

import numpy as np
import pytest

from mub_model import sts
from mub_model.channel import add_noise, analog_receive
from mub_model.rx_float import (STS_LAGS, Finger, sts_check, sts_correlate,
                                sts_drift_correction, sts_first_path, sts_log2, sts_magnitude,
                                sts_time)
from mub_model.tx import transmit_sts

KEY = bytes.fromhex("000102030405060708090a0b0c0d0e0f")
FIT_BOUND = 4


def received(frame, taps, snr_db=None, seed=0, drift=0.0):
    samples = analog_receive(frame.samples, taps, drift=drift)
    if snr_db is not None:
        samples = add_noise(samples, 100.0 / 10.0 ** (snr_db / 10.0), np.random.default_rng(seed))
    return samples


def run(samples, sfd_index, frame, **settings):
    correlation, energy = sts_correlate(samples, sfd_index, frame.chips, frame.n_seg)
    return sts_first_path(correlation, energy, **settings)


# ------------------------------------------------------------------------------
# Correlation and energy
# ------------------------------------------------------------------------------
def test_correlation_and_energy_against_formula():
    frame = transmit_sts(KEY, 0x1234, 16, 2)
    rng = np.random.default_rng(3)
    samples = np.concatenate([frame.samples + rng.normal(0, 3, frame.num_samples)
                              + 1j * rng.normal(0, 3, frame.num_samples), np.zeros(16)])
    sfd = frame.sfd_offset
    correlation, energy = sts_correlate(samples, sfd, frame.chips, 2)
    assert len(correlation) == 64 and STS_LAGS[0] == -56 and STS_LAGS[-1] == 7

    def q(m):
        return samples[m] + samples[m + 1]

    for lag in (-56, -1, 0, 1, 7):
        total = sum(frame.chips[2048 * s + n] * q(sfd + 1024 + 5120 * s + 2 * n + lag)
                    for s in range(2) for n in range(2048))
        assert abs(correlation[lag + 56] - total) < 1e-6, lag
    # pair starts x_s - 56 to x_s + 4101, the larger parity sum
    parity_sums = [sum(abs(q(sfd + 1024 + 5120 * s - 56 + p + 2 * k)) ** 2
                       for s in range(2) for k in range(2079)) for p in (0, 1)]
    assert energy == pytest.approx(max(parity_sums), rel=1e-12)


def test_magnitude_estimate():
    values = np.array([3 + 4j, -8 + 1j, 0 - 5j, -2 - 2j])
    assert list(sts_magnitude(values)) == [5, 8, 5, 2]
    assert list(sts_magnitude(np.array([16 + 8j, -8 - 16j]))) == [19, 19]


def test_piecewise_log2():
    assert [sts_log2(x) for x in (0, 1, 2, 3, 8, 9, 15, 16, 255, 2 ** 40)] == [
        0, 0, 8, 12, 24, 25, 31, 32, 63, 320]


# ------------------------------------------------------------------------------
# Position against the timestamp convention
# ------------------------------------------------------------------------------
@pytest.mark.parametrize("n_seg", [1, 4])
def test_single_path_every_fraction(n_seg):
    frame = transmit_sts(KEY, 99, 16, n_seg)
    rng = np.random.default_rng(n_seg)
    errors = []
    for step in range(64):
        delay = 5 + step / 64
        gain = 0.6 * np.exp(1j * rng.uniform(0, 2 * np.pi))
        sfd_index = frame.sfd_offset + 5
        result = run(received(frame, [Finger(delay, gain)]), sfd_index, frame)
        assert result.found and result.quality > 80
        # a timestamp refers to the start of the held sample
        errors.append(sts_time(sfd_index, result) - 64 * (frame.sfd_offset + delay))
    assert max(np.abs(errors)) <= FIT_BOUND


@pytest.mark.parametrize("n_seg", [1, 4])
@pytest.mark.parametrize("ppm", [-40.0, 40.0])
def test_drift_correction(n_seg, ppm):
    frame = transmit_sts(KEY, 3, 16, n_seg)
    drift = ppm * 1e-6
    delay = 7.3
    samples = received(frame, [Finger(delay, 1.0)], drift=drift)
    arrival = frame.sfd_offset * (1 + drift) + delay
    sfd_index = int(np.floor(arrival))
    result = run(samples, sfd_index, frame)
    word = round(drift * 2 ** 36)
    # K = 2 (1024 + 2047.5 + 2560 (N_seg - 1)) gives the mean chip offset in 1/64 sample
    assert abs(sts_drift_correction(word, n_seg)
               - drift * 64 * (1024 + 2047.5 + 2560 * (n_seg - 1))) <= 0.5
    corrected = sts_time(sfd_index, result, drift=word, n_seg=n_seg) - 64 * arrival
    uncorrected = sts_time(sfd_index, result, drift=0, n_seg=n_seg) - 64 * arrival
    assert abs(corrected) <= FIT_BOUND + 2
    # 40 ppm moves the chips' mean time by 8 (N_seg 1) to 28 (N_seg 4) units
    assert abs(uncorrected) > (20 if n_seg == 4 else FIT_BOUND)


# ------------------------------------------------------------------------------
# First-path rules
# ------------------------------------------------------------------------------
def test_first_path_six_db_below_is_taken():
    frame = transmit_sts(KEY, 7, 16, 4)
    samples = received(frame, [Finger(2.0, 0.5), Finger(12.0, 1.0)], snr_db=0.0, seed=4)
    result = run(samples, frame.sfd_offset + 12, frame)
    assert result.first_lag in (-11, -10, -9)
    assert abs(result.offset - (-10 + 0.5)) < 0.1


def test_path_under_the_floor_is_skipped():
    frame = transmit_sts(KEY, 8, 16, 4)
    # 20 dB below the strongest: over the energy rule, under the 12 dB floor
    samples = received(frame, [Finger(2.0, 0.1), Finger(12.0, 1.0)], seed=5)
    result = run(samples, frame.sfd_offset + 12, frame)
    assert result.first_lag in (-1, 0)
    low_floor = run(samples, frame.sfd_offset + 12, frame, floor=7)
    assert low_floor.first_lag in (-11, -10, -9)


def test_segments_add_coherently():
    qualities = {}
    for n_seg in (1, 4):
        frame = transmit_sts(KEY, 500, 16, n_seg)
        values = [run(received(frame, [Finger(3.0, 1.0)], snr_db=-15.0, seed=seed),
                      frame.sfd_offset + 3, frame).quality for seed in range(6)]
        qualities[n_seg] = np.mean(values)
    # four times the chips: 6 dB more peak over the energy, 8 log2(4) = 16 steps
    assert 12 < qualities[4] - qualities[1] < 20


def test_wrong_key_or_counter_finds_nothing():
    frame = transmit_sts(KEY, 1000, 16, 2)
    samples = received(frame, [Finger(3.0, 1.0)], snr_db=10.0, seed=8)
    for key, v in ((bytes(16), 1000), (KEY, 1001), (KEY, sts.advance(1000, 2))):
        correlation, energy = sts_correlate(samples, frame.sfd_offset + 3, sts.chips(key, v, 2),
                                            2)
        assert not sts_first_path(correlation, energy).found


def test_noise_alone_finds_nothing():
    samples = add_noise(np.zeros(80000), 100.0, np.random.default_rng(11))
    correlation, energy = sts_correlate(samples, 49152, sts.chips(KEY, 0, 1), 1)
    result = sts_first_path(correlation, energy)
    assert not result.found and result.offset is None


def test_silence_floors_the_energy():
    correlation, energy = sts_correlate(np.zeros(80000), 49152, sts.chips(KEY, 0, 1), 1)
    assert energy == 0
    result = sts_first_path(correlation, energy)
    assert result.energy == 1 and not result.found


# ------------------------------------------------------------------------------
# Check against the preamble timestamp
# ------------------------------------------------------------------------------
def test_early_preamble_copy_fails():
    frame = transmit_sts(KEY, 42, 16, 1)
    copy = frame.samples.copy()
    copy[frame.sfd_offset:] = 0
    real = np.concatenate([np.zeros(8), frame.samples])
    samples = analog_receive(real + np.concatenate([copy, np.zeros(8)]), [Finger(0.0, 1.0)])
    # the copy leads by 8 samples, so the preamble timestamp is the copy's
    preamble_ts = 64 * frame.sfd_offset
    sfd_index = frame.sfd_offset + 8
    result = run(samples, sfd_index, frame)
    check = sts_check(result, sts_time(sfd_index, result), preamble_ts)
    assert abs(check.diff - 8 * 64) <= FIT_BOUND
    assert check.fail


def test_fail_rules():
    frame = transmit_sts(KEY, 42, 16, 1)
    samples = received(frame, [Finger(4.25, 1.0)])
    sfd_index = frame.sfd_offset + 4
    result = run(samples, sfd_index, frame)
    ts_sts = sts_time(sfd_index, result)
    truth = 64 * (frame.sfd_offset + 4.25)

    assert not sts_check(result, ts_sts, truth).fail
    assert sts_check(result, ts_sts, truth, counter_ok=False).fail
    assert sts_check(result, ts_sts, truth, counter_ok=False).diff == 0
    assert not sts_check(result, ts_sts, truth - 30).fail
    assert sts_check(result, ts_sts, truth - 40).fail
    assert not sts_check(result, ts_sts, truth - 40, tol=50).fail
    assert sts_check(result, ts_sts, truth, min_quality=result.quality + 1).fail
    assert not sts_check(result, ts_sts, truth, min_quality=result.quality).fail
    assert sts_check(result, ts_sts, truth, ts_valid=False).fail
    assert sts_check(result, ts_sts, truth, fp_offset=64 * 57).fail
    assert not sts_check(result, ts_sts, truth, fp_offset=64 * 56).fail

    # diff saturates at 12 bits and the time difference is taken modulo 2^40
    assert sts_check(result, ts_sts, truth - 5000).diff == 2047
    assert sts_check(result, ts_sts, truth + 5000).diff == -2047
    assert sts_check(result, ts_sts + 2 ** 40, truth).diff == pytest.approx(0, abs=FIT_BOUND)


# ------------------------------------------------------------------------------
# Signals that do not follow the chips
# ------------------------------------------------------------------------------
def lag_zero_energy(samples, sfd_index, n_seg):
    """The energy reference of lag zero alone, which these signals defeat."""
    index = [sfd_index + 1024 + 5120 * s + 2 * n for s in range(n_seg) for n in range(2048)]
    pairs = samples[index] + samples[[i + 1 for i in index]]
    return float(np.sum(np.abs(pairs) ** 2))


def attack_record(frame, form, seed, level=10.0):
    """Preamble and SFD, then cancelling pairs on the chips or energy in the gaps.

    The gap form keeps the noise low, so that its few samples stand out
    against the lag-zero energy.
    """
    rng = np.random.default_rng(seed)
    samples = np.zeros(frame.num_samples + 64, dtype=np.complex128)
    samples[:frame.sfd_offset] = frame.samples[:frame.sfd_offset]
    for segment in range(frame.n_seg):
        x = frame.chip_start(segment)
        if form == "pairs":
            values = level * rng.choice([-1.0, 1.0], 2048)
            samples[x:x + 4096:2] = values
            samples[x + 1:x + 4097:2] = -values
        else:
            samples[x - 56:x] = level * rng.choice([-1.0, 1.0], 56)
    return add_noise(samples, 1.0 if form == "pairs" else 0.01, rng)


@pytest.mark.parametrize("form", ["pairs", "gap"])
@pytest.mark.parametrize("n_seg", [1, 4])
def test_signals_off_the_chips_find_no_path(form, n_seg):
    frame = transmit_sts(KEY, 11, 16, n_seg)
    samples = attack_record(frame, form, seed=n_seg)
    correlation, energy = sts_correlate(samples, frame.sfd_offset, frame.chips, n_seg)
    assert not sts_first_path(correlation, energy).found

    # against the lag-zero energy alone the same signal gives a path
    weak = sts_first_path(correlation, lag_zero_energy(samples, frame.sfd_offset, n_seg))
    assert weak.found and weak.first_lag < 0


@pytest.mark.parametrize("snr_db", [None, -15.0])
def test_energy_reference_of_an_honest_frame(snr_db):
    frame = transmit_sts(KEY, 12, 16, 1)
    samples = received(frame, [Finger(3.0, 1.0)], snr_db=snr_db, seed=13)
    correlation, energy = sts_correlate(samples, frame.sfd_offset + 3, frame.chips, 1)
    # The wider sum adds 31 pairs to the chips' 2,048. At low SNR both
    # parities carry about the same energy and the larger one is taken.
    ratio = energy / lag_zero_energy(samples, frame.sfd_offset + 3, 1)
    assert 1.0 <= ratio < 1.05
