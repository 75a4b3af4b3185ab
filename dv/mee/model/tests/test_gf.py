# GF(2^64) and PolyHash tests

import random

import pytest

from model.crypto import Engine, gf_multiply, gf_multiply_bitwise

X = 1 << 1


def test_reduction_of_x64():
    # x^63 · x = x^64 = x^4 + x^3 + x + 1
    assert gf_multiply(1 << 63, X) == 0x1B
    assert gf_multiply(1 << 63, 1 << 2) == 0x36
    assert gf_multiply(1 << 63, 1 << 63) == gf_multiply_bitwise(1 << 63, 1 << 63)


def test_identity_and_zero():
    rng = random.Random(1)
    for _ in range(50):
        value = rng.getrandbits(64)
        assert gf_multiply(value, 1) == value
        assert gf_multiply(1, value) == value
        assert gf_multiply(value, 0) == 0


@pytest.mark.parametrize("seed", range(4))
def test_two_forms_agree(seed):
    rng = random.Random(seed)
    for _ in range(200):
        left, right = rng.getrandbits(64), rng.getrandbits(64)
        assert gf_multiply(left, right) == gf_multiply_bitwise(left, right)
        assert gf_multiply(left, right) == gf_multiply(right, left)


def test_field_laws():
    rng = random.Random(7)
    for _ in range(100):
        a, b, c = (rng.getrandbits(64) for _ in range(3))
        assert gf_multiply(gf_multiply(a, b), c) == gf_multiply(a, gf_multiply(b, c))
        assert gf_multiply(a, b ^ c) == gf_multiply(a, b) ^ gf_multiply(a, c)


def test_multiplicative_group_order():
    # The polynomial is primitive, so x^(2^64 - 1) = 1 and no smaller power of two divisor of the order gives 1
    def power(base, exponent):
        result = 1
        while exponent:
            if exponent & 1:
                result = gf_multiply(result, base)
            base = gf_multiply(base, base)
            exponent >>= 1
        return result

    order = (1 << 64) - 1
    assert power(X, order) == 1
    for prime in (3, 5, 17, 257, 641, 65537, 6700417):
        assert power(X, order // prime) != 1


def test_polyhash_powers():
    engine = Engine(bytes(range(32)))
    hash_key = engine.hash_key
    words = [random.Random(3).getrandbits(64) for _ in range(8)]
    expected = 0
    for position, word in enumerate(words):
        term = word
        for _ in range(len(words) - position):
            term = gf_multiply(term, hash_key)
        expected ^= term
    assert engine.polyhash(words) == expected
    assert engine.polyhash([0] * 7) == 0
    assert engine.polyhash([1]) == hash_key
