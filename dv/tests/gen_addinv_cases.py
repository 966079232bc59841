#!/usr/bin/env python3
import math
import pathlib
import random

SEED = 20260
WORD = 64
SEL_N = 4
SEL_N0 = 7
VALUE_BUFS = [0, 1, 2, 3, 5]
SIZES = [1, 2, 3, 5, 16, 24, 32, 48, 63, 64]

rng = random.Random(SEED)
out_dir = pathlib.Path(__file__).resolve().parent / "cases"


def modulus(words):
    """Random odd modulus of exactly `words` words with a nonzero top word."""
    top = rng.randrange(1, 1 << WORD)
    low = rng.getrandbits(WORD * (words - 1)) if words > 1 else 0
    return (top << (WORD * (words - 1))) | low | 1


# The testbench loads n into the modulus buffer, x into buffer a and y into
# buffer b (unless b is a or the modulus), runs one command and compares
# buffer dst with expect and the done flag with flag.
def line(op, words, dst, a, b, n, x, y, expect, flag):
    return f"{op} {words} {dst} {a} {b} {n:x} {x:x} {y:x} {expect:x} {int(flag)}"


def pick_bufs(count, avoid=()):
    pool = [k for k in VALUE_BUFS if k not in avoid]
    return rng.sample(pool, count)


def add_cases():
    rows = []
    for words in [1, 2, 3, 5, 16, 32, 64]:
        n = modulus(words)
        pairs = [(0, 0), (n - 1, n - 1), (n - 1, 1), (0, n - 1), (1, n - 1)]
        pairs += [(rng.randrange(n), rng.randrange(n)) for _ in range(3)]
        for x, y in pairs:
            dst, a, b = pick_bufs(3)
            rows.append(line("add", words, dst, a, b, n, x, y, (x + y) % n, 0))
        # dst on an operand, and both operands in one buffer
        x, y = rng.randrange(n), rng.randrange(n)
        a, b = pick_bufs(2)
        rows.append(line("add", words, a, a, b, n, x, y, (x + y) % n, 0))
        rows.append(line("add", words, b, a, b, n, x, y, (x + y) % n, 0))
        rows.append(line("add", words, a, a, a, n, x, x, (2 * x) % n, 0))
    return rows


def sub_cases():
    rows = []
    for words in [1, 2, 3, 5, 16, 32, 64]:
        n = modulus(words)
        x = rng.randrange(n)
        pairs = [(0, 0), (0, n - 1), (n - 1, 0), (0, 1), (n - 1, n - 1), (x, x)]
        pairs += [(rng.randrange(n), rng.randrange(n)) for _ in range(3)]
        for x, y in pairs:
            dst, a, b = pick_bufs(3)
            rows.append(line("sub", words, dst, a, b, n, x, y, (x - y) % n, 0))
        x, y = rng.randrange(n), rng.randrange(n)
        a, b = pick_bufs(2)
        rows.append(line("sub", words, a, a, b, n, x, y, (x - y) % n, 0))
        rows.append(line("sub", words, b, a, b, n, x, y, (x - y) % n, 0))
        rows.append(line("sub", words, a, a, a, n, x, x, 0, 0))
    return rows


def cmp_cases():
    rows = []
    for words in [1, 2, 3, 5, 16, 32, 64]:
        n = modulus(words)
        top = WORD * (words - 1)
        x = rng.randrange(n)
        pairs = [(0, 0), (x, x), (x, x ^ 1), (x ^ 1, x), (1 << top, 0), (0, 1 << top),
                 (rng.getrandbits(WORD * words), rng.getrandbits(WORD * words))]
        for x, y in pairs:
            a, b = pick_bufs(2)
            rows.append(line("cmp", words, 0, a, b, n, x, y, 0, x >= y))
        # Against the modulus buffer, as the sequencer uses it
        full = (1 << (WORD * words)) - 1
        for x in [n - 1, n, min(n + 1, full), 0, full]:
            (a,) = pick_bufs(1)
            rows.append(line("cmp", words, 0, a, SEL_N, n, x, n, 0, x >= n))
    return rows


def odd_part(words):
    while words % 2 == 0:
        words //= 2
    return words


def r2_cases():
    rows = []
    for words in SIZES:
        r = 1 << (WORD * words)
        m = odd_part(words)
        # Smallest top word. N must stay above 2^(64(s-1)), so s = 1 takes 3.
        low = rng.getrandbits(WORD * (words - 1)) | 1 if words > 1 else 3
        low_top = (1 << (WORD * (words - 1))) | low
        for n in [modulus(words), modulus(words), r - 1, low_top]:
            (dst,) = pick_bufs(1)
            rows.append(line("r2", words, dst, 0, 0, n, 0, 0, (pow(2, m) * r) % n, 0))
    return rows


def inv_row(words, n, x):
    a, dst = pick_bufs(2)
    if math.gcd(x, n) == 1:
        return line("inv", words, dst, a, 0, n, x, 0, pow(x, -1, n), 0)
    return line("inv", words, dst, a, 0, n, x, 0, 0, 1)


def shared_factor(words):
    """Odd modulus divisible by 3 and a value sharing that factor."""
    while True:
        n = modulus(words)
        n -= n % 3
        if n % 2 == 0:
            n -= 3
        if n.bit_length() > WORD * (words - 1):
            break
    return n, 3 * rng.randrange(1, n // 3)


def inv_cases():
    rows = []
    for words in [1, 2, 3, 5, 16, 32]:
        n = modulus(words)
        for x in [0, 1, n - 1, rng.randrange(n), rng.randrange(n)]:
            rows.append(inv_row(words, n, x))
        n, x = shared_factor(words)
        rows.append(inv_row(words, n, x))
    for words in [64]:
        n = modulus(words)
        rows.append(inv_row(words, n, rng.randrange(n)))
    # A gcd whose low word is 1 but whose upper words are not zero
    for words in [2, 3]:
        n = modulus(words) & ~((1 << WORD) - 1) | 1
        rows.append(inv_row(words, n, 0))
        g = (1 << WORD) + 1
        p = rng.getrandbits(WORD * (words - 1)) | (1 << (WORD * (words - 1) - 1)) | 1
        q = rng.randrange(1, p)
        rows.append(inv_row(words, g * p if (g * p).bit_length() <= WORD * words else g * (p >> 2 | 1), g * q))
    return rows


def n0_cases():
    rows = []
    mask = (1 << WORD) - 1
    words = [1, 3, mask, mask - 2] + [rng.getrandbits(WORD) | 1 for _ in range(20)]
    for n in words:
        rows.append(line("n0", 1, SEL_N0, 0, 0, n, 0, 0, (-pow(n, -1, 1 << WORD)) & mask, 0))
    return rows


def addp_cases():
    # Own generator, so that the other case files keep their values.
    local = random.Random(SEED + 7)
    rows = []
    for words in [1, 2, 3, 5, 16, 32, 33, 63, 64]:
        full = (1 << (WORD * words)) - 1
        n = modulus(words)
        pairs = [(0, 0), (full, 1), (1, full), (full, full), (full, 0), (1 << (WORD * words - 1),) * 2]
        pairs += [(local.getrandbits(WORD * words), local.getrandbits(WORD * words)) for _ in range(3)]
        for x, y in pairs:
            dst, a, b = local.sample(VALUE_BUFS, 3)
            rows.append(line("addp", words, dst, a, b, n, x, y, (x + y) & full, (x + y) > full))
        # dst on an operand, both operands in one buffer, and b on the modulus buffer
        x, y = local.getrandbits(WORD * words), local.getrandbits(WORD * words)
        a, b = local.sample(VALUE_BUFS, 2)
        rows.append(line("addp", words, a, a, b, n, x, y, (x + y) & full, (x + y) > full))
        rows.append(line("addp", words, b, a, b, n, x, y, (x + y) & full, (x + y) > full))
        rows.append(line("addp", words, a, a, a, n, x, x, (2 * x) & full, 2 * x > full))
        rows.append(line("addp", words, b, a, SEL_N, n, x, n, (x + n) & full, (x + n) > full))
    return rows


def main():
    header = f"# Written by dv/tests/gen_addinv_cases.py, seed {SEED}. Do not edit by hand."
    for name, rows in [("add", add_cases()), ("sub", sub_cases()), ("cmp", cmp_cases()),
                       ("r2", r2_cases()), ("inv", inv_cases()), ("n0", n0_cases()),
                       ("addp", addp_cases())]:
        path = out_dir / f"addinv_{name}.txt"
        path.write_text("\n".join([header] + rows) + "\n")


if __name__ == "__main__":
    main()
