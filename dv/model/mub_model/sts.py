# ==============================================================================
# sts.py : AES-128 and the STS chip sequence
# ==============================================================================

import functools

import numpy as np

# ------------------------------------------------------------------------------
# Sizes
# ------------------------------------------------------------------------------
BLOCK_BYTES = 16
ROUNDS = 10
CHIPS_PER_BLOCK = 8 * BLOCK_BYTES
SEGMENT_CHIPS = 2048
BLOCKS_PER_SEGMENT = SEGMENT_CHIPS // CHIPS_PER_BLOCK
COUNTER_MASK = 0xFFFFFFFF


# ------------------------------------------------------------------------------
# Field arithmetic, GF(2^8) modulo x^8 + x^4 + x^3 + x + 1
# ------------------------------------------------------------------------------
def xtime(value):
    value = np.asarray(value, dtype=np.uint16) << 1
    return (value ^ np.where(value & 0x100, 0x11B, 0)).astype(np.uint8)


def multiply(a, b):
    product = 0
    for bit in range(8):
        if (b >> bit) & 1:
            product ^= a
        a = ((a << 1) ^ (0x11B if a & 0x80 else 0)) & 0xFF
    return product


@functools.lru_cache(maxsize=None)
def sbox():
    """S-box from the inverse in GF(2^8) and the affine map."""
    inverse = [0] * 256
    for a in range(1, 256):
        for b in range(1, 256):
            if multiply(a, b) == 1:
                inverse[a] = b
                break

    table = np.zeros(256, dtype=np.uint8)
    for value in range(256):
        b = inverse[value]
        s = 0
        for i in range(8):
            bit = ((b >> i) ^ (b >> ((i + 4) % 8)) ^ (b >> ((i + 5) % 8))
                   ^ (b >> ((i + 6) % 8)) ^ (b >> ((i + 7) % 8)) ^ (0x63 >> i)) & 1
            s |= bit << i
        table[value] = s
    table.setflags(write=False)
    return table


# ------------------------------------------------------------------------------
# Key expansion
# ------------------------------------------------------------------------------
def as_bytes(value):
    """16 bytes, byte 0 first, from bytes or a 128-bit integer (byte 0 in bits 127:120)."""
    if isinstance(value, (int, np.integer)):
        return int(value).to_bytes(BLOCK_BYTES, "big")
    value = bytes(value)
    if len(value) != BLOCK_BYTES:
        raise ValueError(f"{len(value)} bytes given, 16 needed")
    return value


def expand_key(key):
    """The 44 words w[0..43] as (44, 4) bytes."""
    words = np.zeros((4 * (ROUNDS + 1), 4), dtype=np.uint8)
    words[:4] = np.frombuffer(as_bytes(key), dtype=np.uint8).reshape(4, 4)
    rcon = 1
    for i in range(4, len(words)):
        temp = words[i - 1].copy()
        if i % 4 == 0:
            temp = sbox()[np.roll(temp, -1)]
            temp[0] ^= rcon
            rcon = int(xtime(rcon))
        words[i] = words[i - 4] ^ temp
    return words


def round_keys(key):
    """(11, 16) bytes, round key r in the state's byte order."""
    return expand_key(key).reshape(ROUNDS + 1, BLOCK_BYTES)


# ------------------------------------------------------------------------------
# Cipher, many blocks at once
# ------------------------------------------------------------------------------
# State byte r + 4 c holds row r of column c, and row r moves left by r columns.
SHIFT_ROWS = np.array([(r + 4 * ((c + r) % 4)) for c in range(4) for r in range(4)])


def mix_columns(state):
    columns = state.reshape(-1, 4, 4)
    rotated = np.roll(columns, -1, axis=2)
    total = columns[:, :, 0] ^ columns[:, :, 1] ^ columns[:, :, 2] ^ columns[:, :, 3]
    mixed = columns ^ total[:, :, None] ^ xtime(columns ^ rotated)
    return mixed.reshape(state.shape)


def encrypt_blocks(key, blocks, trace=None):
    """AES-128 of each row of an (n, 16) byte array or of a byte string.

    trace, a list when given, receives the state at the start of every
    round (after the first AddRoundKey) and the output.
    """
    if isinstance(blocks, (bytes, bytearray)):
        blocks = np.frombuffer(blocks, dtype=np.uint8)
    state = np.array(blocks, dtype=np.uint8).reshape(-1, BLOCK_BYTES)
    keys = round_keys(key)
    state = state ^ keys[0]
    for index in range(1, ROUNDS + 1):
        if trace is not None:
            trace.append(state.copy())
        state = sbox()[state][:, SHIFT_ROWS]
        if index < ROUNDS:
            state = mix_columns(state)
        state = state ^ keys[index]
    if trace is not None:
        trace.append(state.copy())
    return state


def encrypt(key, block):
    """AES-128 of one 16-byte block, returned as bytes."""
    block = np.frombuffer(as_bytes(block), dtype=np.uint8)
    return encrypt_blocks(key, block[None, :])[0].tobytes()


# ------------------------------------------------------------------------------
# Counter mode and chips
# ------------------------------------------------------------------------------
def counter_value(value):
    return int.from_bytes(as_bytes(value), "big")


def counter_blocks(v, count):
    """V_j = {V[127:32], (V[31:0] + j) mod 2^32} for j = 0 to count - 1, as (count, 16) bytes."""
    v = counter_value(v)
    high = v & ~COUNTER_MASK
    rows = [(high | ((v + j) & COUNTER_MASK)).to_bytes(BLOCK_BYTES, "big") for j in range(count)]
    return np.frombuffer(b"".join(rows), dtype=np.uint8).reshape(count, BLOCK_BYTES)


def counter_fits(v, n_seg):
    """Whether a frame may use V: V[31:0] + 16 N_seg, not wrapped, is at most FFFFFFFF."""
    return (counter_value(v) & COUNTER_MASK) + BLOCKS_PER_SEGMENT * n_seg <= COUNTER_MASK


def advance(v, n_seg):
    """Counter value after one frame of n_seg segments."""
    v = counter_value(v)
    return (v & ~COUNTER_MASK) | ((v + BLOCKS_PER_SEGMENT * n_seg) & COUNTER_MASK)


def chip_blocks(key, v, n_seg):
    """Cipher blocks AES_K(V_j) of one frame, (16 n_seg, 16) bytes."""
    return encrypt_blocks(key, counter_blocks(v, BLOCKS_PER_SEGMENT * n_seg))


def chip_stream(key, v, count):
    """The first count chips from block V_0 on, +1 for a zero bit, bit 7 of byte 0 first."""
    blocks = encrypt_blocks(key, counter_blocks(v, -(-count // CHIPS_PER_BLOCK)))
    bits = np.unpackbits(blocks.reshape(-1), bitorder="big")[:count]
    return 1 - 2 * bits.astype(np.int64)


def chips(key, v, n_seg):
    """STS chips of one frame of n_seg segments."""
    return chip_stream(key, v, SEGMENT_CHIPS * n_seg)


def key_words(value):
    """Register words 0 to 3, byte 4 i in bits 31:24 of word i."""
    data = as_bytes(value)
    return [int.from_bytes(data[4 * i:4 * i + 4], "big") for i in range(4)]
