# ==============================================================================
# test_sts.py : AES-128 and STS chip sequence
# ==============================================================================

import numpy as np
import pytest
from cryptography.hazmat.primitives.ciphers import Cipher, algorithms, modes

from mub_model import framing, sts, transmit
from mub_model.tx import transmit_sts

# ------------------------------------------------------------------------------
# FIPS-197 example vectors, typed from the standard
# ------------------------------------------------------------------------------
APPENDIX_KEY = "2b7e151628aed2a6abf7158809cf4f3c"
APPENDIX_WORDS = {4: "a0fafe17", 5: "88542cb1", 6: "23a33939", 7: "2a6c7605",
                  40: "d014f9a8", 41: "c9ee2589", 42: "e13f0cc8", 43: "b6630ca6"}
APPENDIX_B_INPUT = "3243f6a8885a308d313198a2e0370734"
APPENDIX_B_ROUNDS = {1: "193de3bea0f4e22b9ac68d2ae9f84808",
                     2: "a49c7ff2689f352b6b5bea43026a5049",
                     10: "eb40f21e592e38848ba113e71bc342d2"}
APPENDIX_B_OUTPUT = "3925841d02dc09fbdc118597196a0b32"

APPENDIX_C1_KEY = "000102030405060708090a0b0c0d0e0f"
APPENDIX_C1_INPUT = "00112233445566778899aabbccddeeff"
APPENDIX_C1_ROUNDS = {1: "00102030405060708090a0b0c0d0e0f0",
                      2: "89d810e8855ace682d1843d8cb128fe4",
                      10: "bd6e7c3df2b5779e0b61216e8b10b689"}
APPENDIX_C1_OUTPUT = "69c4e0d86a7b0430d8cdb78070b4c55a"


def reference_ecb(key, data):
    encryptor = Cipher(algorithms.AES(key), modes.ECB()).encryptor()
    return encryptor.update(data) + encryptor.finalize()


def test_sbox_entries():
    table = sts.sbox()
    assert (table[0x00], table[0x01], table[0x53], table[0xFF]) == (0x63, 0x7C, 0xED, 0x16)
    assert sorted(table.tolist()) == list(range(256))


def test_key_expansion_appendix_a1():
    words = sts.expand_key(bytes.fromhex(APPENDIX_KEY))
    assert bytes(words[:4].reshape(-1)).hex() == APPENDIX_KEY
    for index, word in APPENDIX_WORDS.items():
        assert bytes(words[index]).hex() == word, index


@pytest.mark.parametrize("key,data,rounds,output", [
    (APPENDIX_KEY, APPENDIX_B_INPUT, APPENDIX_B_ROUNDS, APPENDIX_B_OUTPUT),
    (APPENDIX_C1_KEY, APPENDIX_C1_INPUT, APPENDIX_C1_ROUNDS, APPENDIX_C1_OUTPUT),
])
def test_cipher_examples(key, data, rounds, output):
    trace = []
    result = sts.encrypt_blocks(bytes.fromhex(key), bytes.fromhex(data), trace)
    assert len(trace) == 11
    for index, state in rounds.items():
        assert trace[index - 1][0].tobytes().hex() == state, index
    assert result[0].tobytes().hex() == output
    assert sts.encrypt(bytes.fromhex(key), bytes.fromhex(data)).hex() == output


def test_cipher_against_library():
    rng = np.random.default_rng(197)
    for _ in range(200):
        key = rng.integers(0, 256, 16, dtype=np.uint8).tobytes()
        data = rng.integers(0, 256, 16 * 8, dtype=np.uint8).tobytes()
        assert sts.encrypt_blocks(key, data).tobytes() == reference_ecb(key, data)


def test_integer_and_byte_forms_agree():
    key = int(APPENDIX_KEY, 16)
    assert sts.encrypt(key, int(APPENDIX_B_INPUT, 16)).hex() == APPENDIX_B_OUTPUT
    with pytest.raises(ValueError):
        sts.encrypt(bytes(15), bytes(16))


# ------------------------------------------------------------------------------
# Counter mode
# ------------------------------------------------------------------------------
def test_counter_blocks_match_library_ctr():
    rng = np.random.default_rng(5)
    for n_seg in (1, 2, 4):
        key = rng.integers(0, 256, 16, dtype=np.uint8).tobytes()
        v = rng.integers(0, 256, 16, dtype=np.uint8).tobytes()
        v = v[:12] + (0x00010000).to_bytes(4, "big")
        encryptor = Cipher(algorithms.AES(key), modes.CTR(v)).encryptor()
        stream = encryptor.update(bytes(256 * n_seg)) + encryptor.finalize()
        assert sts.chip_blocks(key, v, n_seg).tobytes() == stream


def test_counter_wraps_in_low_word_only():
    v = (0x0123456789ABCDEF01234567 << 32) | 0xFFFFFFF8
    blocks = sts.counter_blocks(v, 16)
    assert blocks[7].tobytes().hex() == "0123456789abcdef01234567ffffffff"
    assert blocks[8].tobytes().hex() == "0123456789abcdef0123456700000000"
    assert blocks[15].tobytes().hex() == "0123456789abcdef0123456700000007"
    assert sts.advance(v, 1) == (0x0123456789ABCDEF01234567 << 32) | 0x00000008
    assert sts.advance(v, 4) == (0x0123456789ABCDEF01234567 << 32) | 0x00000038


def test_chip_order_and_signs():
    key = bytes.fromhex(APPENDIX_C1_KEY)
    v = 0x00000000_00000000_00000000_00000005
    values = sts.chips(key, v, 2)
    assert values.shape == (4096,)
    assert set(np.unique(values).tolist()) == {-1, 1}

    for n in (0, 1, 7, 8, 127, 128, 1000, 2047, 2048, 4095):
        block = reference_ecb(key, (v + n // 128).to_bytes(16, "big"))
        byte = block[(n % 128) // 8]
        bit = (byte >> (7 - n % 8)) & 1
        assert values[n] == (1 if bit == 0 else -1), n


def test_frame_chips_extend_shorter_frames():
    key = bytes(range(16, 32))
    v = 0xFEDCBA98_76543210_00112233_7FFFFFF0
    four = sts.chips(key, v, 4)
    assert np.array_equal(sts.chip_stream(key, v, 8192), four)
    assert np.array_equal(sts.chips(key, v, 1), four[:2048])
    assert np.array_equal(sts.chips(key, sts.advance(v, 1), 1), four[2048:4096])


def test_register_words():
    words = sts.key_words(bytes.fromhex(APPENDIX_KEY))
    assert words == [0x2B7E1516, 0x28AED2A6, 0xABF71588, 0x09CF4F3C]


def test_chip_stream_any_length():
    key = bytes(range(16))
    frame = sts.chips(key, 77, 1)
    for count in (1, 127, 128, 129, 2048):
        assert np.array_equal(sts.chip_stream(key, 77, count), frame[:count])


# ------------------------------------------------------------------------------
# Transmit frames
# ------------------------------------------------------------------------------
def reference_chips(key, v, count):
    """Chips from library counter-mode blocks, low word wrapped by hand."""
    values = []
    for j in range(-(-count // 128)):
        block = (v & ~0xFFFFFFFF) | ((v + j) & 0xFFFFFFFF)
        data = reference_ecb(key, block.to_bytes(16, "big"))
        values += [1 - 2 * ((byte >> (7 - i)) & 1) for byte in data for i in range(8)]
    return np.array(values[:count])


@pytest.mark.parametrize("n_rep,n_seg", [(16, 1), (64, 2), (128, 4), (33, 4)])
def test_sts_frame_layout(n_rep, n_seg):
    rng = np.random.default_rng(n_rep + n_seg)
    key = rng.integers(0, 256, 16, dtype=np.uint8).tobytes()
    v = int.from_bytes(rng.integers(0, 256, 16, dtype=np.uint8).tobytes(), "big")
    frame = transmit_sts(key, v, n_rep, n_seg)
    sfd = 2048 * (n_rep + 8)
    assert frame.sfd_offset == sfd
    assert frame.num_samples == sfd + 5120 * n_seg
    assert not frame.iq[:, 1].any()

    # preamble and SFD as in a data frame
    data_frame = transmit(3, b"", b"\x00", n_rep)
    assert np.array_equal(frame.iq[:sfd], data_frame.iq[:sfd])

    # gap, then chips times 10, each held two samples
    expected = reference_chips(key, v, 2048 * n_seg)
    for segment in range(n_seg):
        start = sfd + 5120 * segment
        assert not frame.iq[start:start + 1024].any(), segment
        rail = frame.iq[start + 1024:start + 5120, 0]
        chips = expected[2048 * segment:2048 * (segment + 1)]
        assert np.array_equal(rail, np.repeat(10 * chips, 2)), segment
        assert frame.chip_start(segment) == start + 1024


def test_specification_example():
    key = bytes.fromhex("000102030405060708090A0B0C0D0E0F")
    v = 0x00112233445566778899AABBCCDDEEFF
    blocks = sts.chip_blocks(key, v, 1)
    assert blocks[0].tobytes().hex() == APPENDIX_C1_OUTPUT
    assert blocks[1].tobytes().hex() == "dd78873daa5d87f8e497bef5411ece32"
    chips = sts.chips(key, v, 1)
    assert list(chips[:8]) == [1, -1, -1, 1, -1, 1, 1, -1]
    assert list(chips[128:136]) == [-1, -1, 1, -1, -1, -1, 1, -1]


def test_counter_limit():
    assert sts.counter_fits(0xFFFFFFEF, 1)
    assert not sts.counter_fits(0xFFFFFFF0, 1)
    assert sts.counter_fits((0xABCD << 32) | 0xFFFFFFBF, 4)
    assert not sts.counter_fits((0xABCD << 32) | 0xFFFFFFC0, 4)
    with pytest.raises(ValueError):
        transmit_sts(bytes(16), 0xFFFFFFF0, 16, 1)


def test_sts_frame_counter_and_refusals():
    frame = transmit_sts(bytes(16), (7 << 32) | 0xFFFFFFD0, 16, 2)
    assert frame.next_v == (7 << 32) | 0xFFFFFFF0
    assert framing.sts_segments(3) is None
    assert [framing.sts_segments(code) for code in range(3)] == [1, 2, 4]
    with pytest.raises(ValueError):
        transmit_sts(bytes(16), 0, 16, 3)
    with pytest.raises(ValueError):
        transmit_sts(bytes(16), 0, 15, 1)
