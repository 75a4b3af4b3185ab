# Engine cryptography

from cryptography.hazmat.primitives.ciphers import Cipher, algorithms, modes

MASK_64 = (1 << 64) - 1
MASK_56 = (1 << 56) - 1
LINE_BYTES = 64

# Domain codes of the AES inputs
DOMAIN_KEYSTREAM = 0x01
DOMAIN_DATA_TAG = 0x02
DOMAIN_NODE_TAG = 0x03
DOMAIN_HASH_KEY = 0x04

# Low terms of the reduction polynomial x^64 + x^4 + x^3 + x + 1
REDUCTION = 0x1B


def gf_multiply(left, right):
    """Product in GF(2^64), bit j being the coefficient of x^j."""
    product = 0
    while right:
        if right & 1:
            product ^= left
        right >>= 1
        left <<= 1
        if left >> 64:
            left = (left & MASK_64) ^ REDUCTION
    return product


def gf_multiply_bitwise(left, right):
    """Carry-less product reduced afterwards, as a second form of gf_multiply."""
    wide = 0
    for bit in range(64):
        if right >> bit & 1:
            wide ^= left << bit
    for bit in range(126, 63, -1):
        if wide >> bit & 1:
            wide ^= (1 << bit) | (REDUCTION << (bit - 64))
    return wide


def block_words(block, count):
    """First count 64-bit words of a 512-bit block, word w being bits 64w + 63 to 64w."""
    return [block >> (64 * word) & MASK_64 for word in range(count)]


def block_to_int(data):
    """A 64-byte block as it appears on the data bus: byte n is bits 8n + 7 to 8n."""
    return int.from_bytes(bytes(data), "little")


def int_to_block(value):
    return value.to_bytes(LINE_BYTES, "little")


def keystream_input(block, line_address, major, minor):
    return DOMAIN_KEYSTREAM << 120 | block << 112 | line_address << 72 | major << 6 | minor


def data_mask_input(line_address, major, minor):
    return DOMAIN_DATA_TAG << 120 | line_address << 72 | major << 6 | minor


def node_mask_input(level, index, parent_counter):
    return DOMAIN_NODE_TAG << 120 | level << 112 | index << 72 | (parent_counter & MASK_56)


def hash_key_input():
    return DOMAIN_HASH_KEY << 120


class Engine:
    """AES-256 under one key and the functions built on it."""

    def __init__(self, key):
        if isinstance(key, int):
            key = key.to_bytes(32, "big")
        if len(key) != 32:
            raise ValueError("the key must be 32 bytes")
        self.key = bytes(key)
        self._cipher = Cipher(algorithms.AES(self.key), modes.ECB())
        self.hash_key = self.encrypt(hash_key_input()) & MASK_64

    def encrypt_bytes(self, data):
        """ECB encryption of whole 16-byte blocks."""
        encryptor = self._cipher.encryptor()
        return encryptor.update(bytes(data)) + encryptor.finalize()

    def encrypt(self, value):
        """E(K, X) for a 128-bit X whose first byte is X[127:120]."""
        return int.from_bytes(self.encrypt_bytes(value.to_bytes(16, "big")), "big")

    def encrypt_many(self, values):
        """E(K, X) for many inputs in one call."""
        output = self.encrypt_bytes(b"".join(value.to_bytes(16, "big") for value in values))
        return [int.from_bytes(output[16 * n:16 * n + 16], "big") for n in range(len(values))]

    def keystream(self, line_address, major, minor):
        """64 keystream bytes of a line, byte 16b + j from output byte j of block b."""
        inputs = b"".join(keystream_input(block, line_address, major, minor).to_bytes(16, "big") for block in range(4))
        return self.encrypt_bytes(inputs)

    def crypt_line(self, data, line_address, major, minor):
        """Encrypt or decrypt 64 bytes under a line counter."""
        stream = self.keystream(line_address, major, minor)
        return bytes(left ^ right for left, right in zip(bytes(data), stream))

    def polyhash(self, words):
        """w_0 H^n + w_1 H^(n-1) + ... + w_(n-1) H."""
        accumulator = 0
        for word in words:
            accumulator = gf_multiply(accumulator ^ word, self.hash_key)
        return accumulator

    def data_tag(self, ciphertext, line_address, major, minor):
        hashed = self.polyhash(block_words(block_to_int(ciphertext), 8))
        return hashed ^ (self.encrypt(data_mask_input(line_address, major, minor)) & MASK_64)

    def node_tag(self, body, level, index, parent_counter):
        """Tag of a leaf block (level 0) or node over bits 447:0 of its block."""
        hashed = self.polyhash(block_words(body, 7))
        return hashed ^ (self.encrypt(node_mask_input(level, index, parent_counter)) & MASK_64)

    def node_masks(self, level, indices, parent_counter=0):
        """Low 64 bits of the node tag masks of many nodes of one level under one parent counter."""
        outputs = self.encrypt_many([node_mask_input(level, index, parent_counter) for index in indices])
        return [output & MASK_64 for output in outputs]

    def seal_line(self, plaintext, line_address, major, minor):
        """Ciphertext and tag of a line under its counter."""
        ciphertext = self.crypt_line(plaintext, line_address, major, minor)
        return ciphertext, self.data_tag(ciphertext, line_address, major, minor)


def key_registers(key):
    """KEY0 to KEY7: KEYn holds key bytes 4n to 4n + 3, byte 4n in bits 31:24."""
    if isinstance(key, int):
        key = key.to_bytes(32, "big")
    return [int.from_bytes(key[4 * n:4 * n + 4], "big") for n in range(8)]
