#!/usr/bin/env python3
"""Write the Montgomery pair unit test scripts into dv/tests/cases/mont_*.txt.

Expected values come from Python integers and pow. Each script is a list of
commands read by the unit testbench (dv/unit/mont). Run from any directory:
the files land next to this script, in cases/.
"""

import os
import random

SEED = 20240611
WORD = 64
MASK = (1 << WORD) - 1
P_SRC, Q_SRC, ONE_SRC = 0, 1, 2
STREAM = 4
SEL_N, SEL_N0 = 4, 5
HEADER = "# Written by dv/tests/gen_mont_cases.py. Do not edit by hand."


def words_of(value, count):
    return [(value >> (WORD * k)) & MASK for k in range(count)]


def value_of(words):
    return sum(w << (WORD * k) for k, w in enumerate(words))


def random_modulus(rng, s):
    top = rng.getrandbits(WORD) | (1 << (WORD - 1))
    low = rng.getrandbits(WORD * (s - 1)) if s > 1 else 0
    return (top << (WORD * (s - 1))) | low | 1


class Script:
    """Tracks the operand file as the pair should leave it after each step."""

    def __init__(self, name):
        self.name = name
        self.lines = [HEADER]
        self.regions = [[0] * 64 for _ in range(4)]
        self.modulus = [0] * 64
        self.n0 = 0
        self.stream = []

    def comment(self, text):
        self.lines.append("# " + text)

    def load(self, sel, words):
        self.lines.append("load %d %d %s" % (sel, len(words), " ".join("%x" % w for w in words)))
        if sel < 4:
            self.regions[sel][: len(words)] = words
        elif sel == SEL_N:
            self.modulus[: len(words)] = words
        else:
            self.n0 = words[0]

    def load_value(self, sel, value, count):
        self.load(sel, words_of(value, count))

    def check(self, sel, count):
        if sel < 4:
            words = self.regions[sel][:count]
        elif sel == SEL_N:
            words = self.modulus[:count]
        else:
            words = [self.n0]
        self.lines.append("check %d %d %s" % (sel, count, " ".join("%x" % w for w in words)))

    @staticmethod
    def fields(len_a, len_b, p_region, q_region, units):
        values = [len_a, len_b, p_region, q_region]
        for unit in units:
            values += list(unit)
        return " ".join(str(v) for v in values)

    def step(self, len_a, len_b, p_region, q_region, units):
        """units: list of two (en, plain, bsrc, dst) tuples, mont0 first."""
        self.lines.append("step " + self.fields(len_a, len_b, p_region, q_region, units))
        self.apply(len_a, len_b, p_region, q_region, units)

    def clear_under(self, second, aborts, len_a, len_b, p_region, q_region, units):
        """A clear with aborts and a second pulse in it, then a step held
        through it. The clear drops any running step."""
        self.lines.append(
            "clearunder %d %d %s %s"
            % (second, len(aborts), " ".join(str(a) for a in aborts),
               self.fields(len_a, len_b, p_region, q_region, units))
        )
        self.regions = [[0] * 64 for _ in range(4)]
        self.modulus = [0] * 64
        self.n0 = 0
        self.apply(len_a, len_b, p_region, q_region, units)

    def apply(self, len_a, len_b, p_region, q_region, units):
        modulus = value_of(self.modulus[:len_a])
        streams = [value_of(self.regions[p_region][:len_a]), value_of(self.regions[q_region][:len_a])]
        writes = []
        for unit, (en, plain, bsrc, dst) in enumerate(units):
            if not en:
                continue
            a = streams[unit]
            if plain:
                if bsrc == ONE_SRC:
                    b = 1
                else:
                    source = p_region if bsrc == P_SRC else q_region
                    b = value_of(self.regions[source][:len_b])
                result, count = a * b, len_a + len_b
            else:
                b = 1 if bsrc == ONE_SRC else streams[bsrc]
                r_inv = pow(1 << (WORD * len_a), -1, modulus)
                result, count = a * b * r_inv % modulus, len_a
            writes.append((dst, words_of(result, count)))
        for dst, words in writes:
            if dst == STREAM:
                self.lines.append("stream %d %s" % (len(words), " ".join("%x" % w for w in words)))
            else:
                self.regions[dst][: len(words)] = words

    def cmd(self, text):
        self.lines.append(text)

    def write(self, folder):
        self.lines.append("end")
        with open(os.path.join(folder, self.name), "w") as handle:
            handle.write("\n".join(self.lines) + "\n")


def mont_unit(bsrc, dst):
    return (1, 0, bsrc, dst)


OFF = (0, 0, 0, 0)


def modulus_setup(script, rng, s):
    modulus = random_modulus(rng, s)
    n0 = (-pow(modulus, -1, 1 << WORD)) % (1 << WORD)
    script.load_value(SEL_N, modulus, s)
    script.load(SEL_N0, [n0])
    return modulus


def modular_cases(rng):
    script = Script("mont_modular.txt")
    for s in [1, 2, 3, 5, 16, 24, 32, 48, 63, 64]:
        script.comment("modular products at s = %d" % s)
        modulus = modulus_setup(script, rng, s)
        values = [rng.randrange(modulus) for _ in range(4)]
        if s in (3, 48):
            values[0] = values[1] = modulus - 1
        if s == 5:
            values[2] = 0
        for region, value in enumerate(values):
            script.load_value(region, value, s)

        script.comment("single step, B from Q")
        script.step(s, 0, 0, 1, [mont_unit(Q_SRC, 2), OFF])
        script.cmd("wait")
        script.check(2, s)

        script.comment("mont1 alone, B from P")
        script.step(s, 0, 3, 0, [OFF, mont_unit(P_SRC, 1)])
        script.cmd("wait")
        script.check(1, s)

        script.comment("conversion with B = 1, then ladder steps in place")
        script.step(s, 0, 1, 2, [mont_unit(ONE_SRC, 3), OFF])
        script.step(s, 0, 0, 1, [mont_unit(Q_SRC, 0), mont_unit(Q_SRC, 1)])
        script.step(s, 0, 0, 1, [mont_unit(P_SRC, 0), mont_unit(P_SRC, 1)])
        script.cmd("wait")
        for region in range(4):
            script.check(region, s)

        script.comment("back-to-back squarings in place")
        for _ in range(4):
            script.step(s, 0, 2, 2, [mont_unit(P_SRC, 2), OFF])
        script.cmd("measure square %d 4" % s)
        script.cmd("wait")
        script.check(2, s)

        script.comment("back-to-back MSD steps, S in region 0 and C in region 1")
        for _ in range(4):
            script.step(s, 0, 0, 1, [mont_unit(P_SRC, 0), mont_unit(P_SRC, 1)])
        script.cmd("measure msd %d 4" % s)
        script.cmd("wait")
        script.check(0, s)
        script.check(1, s)
    return script


def plain_cases(rng):
    script = Script("mont_plain.txt")
    modulus_setup(script, rng, 4)
    for region in range(4):
        script.load(region, [rng.getrandbits(WORD) for _ in range(64)])
    script.regions[0][0] = MASK
    script.load(0, [MASK])

    def plain(len_a, len_b, p_region, q_region, units, checks):
        script.step(len_a, len_b, p_region, q_region, units)
        script.cmd("wait")
        for region, count in checks:
            script.check(region, count)

    script.comment("16 x 16 words into a region")
    plain(16, 16, 0, 1, [(1, 1, Q_SRC, 2), OFF], [(2, 32)])
    script.comment("32 x 32 words on mont1, B from P")
    plain(32, 32, 0, 1, [OFF, (1, 1, P_SRC, 3)], [(3, 64)])
    script.comment("1 x 1 and 3 x 5 words, B longer than A")
    plain(1, 1, 0, 1, [(1, 1, Q_SRC, 2), OFF], [(2, 2)])
    plain(3, 5, 0, 1, [(1, 1, Q_SRC, 2), OFF], [(2, 8)])
    script.comment("both units at once, one in place")
    plain(8, 4, 2, 3, [(1, 1, Q_SRC, 2), (1, 1, P_SRC, 1)], [(1, 12), (2, 12)])
    script.comment("B = 1")
    plain(20, 1, 3, 0, [(1, 1, ONE_SRC, 2), OFF], [(2, 21)])
    script.comment("64 x 1 words to the stream")
    plain(64, 1, 0, 1, [(1, 1, Q_SRC, STREAM), OFF], [])
    script.comment("64 x 32 words to the stream from mont1, which stalls as the output starts")
    script.cmd("stall 2200")
    plain(64, 32, 2, 3, [OFF, (1, 1, P_SRC, STREAM)], [])
    script.comment("a modular step right after a plain one")
    script.load_value(0, rng.randrange(value_of(script.modulus[:4])), 4)
    script.step(5, 3, 1, 2, [(1, 1, Q_SRC, 3), OFF])
    script.step(4, 0, 0, 0, [mont_unit(P_SRC, 2), OFF])
    script.cmd("wait")
    script.check(3, 8)
    script.check(2, 4)
    return script


def control_cases(rng):
    script = Script("mont_control.txt")
    s = 16
    modulus = modulus_setup(script, rng, s)
    for region in range(4):
        script.load_value(region, rng.randrange(modulus), s)

    script.comment("abort in the prologue, in the iterations and in the output pass")
    for delay in [3, 150, 290]:
        script.lines.append(
            "step %d 0 0 1 1 0 %d 2 1 0 %d 3" % (s, P_SRC, Q_SRC)
        )
        script.cmd("abort %d" % delay)
        script.cmd("wait")
        script.comment("regions 2 and 3 are undefined after the abort")
        script.load_value(2, rng.randrange(modulus), s)
        script.load_value(3, rng.randrange(modulus), s)
        script.step(s, 0, 0, 1, [mont_unit(Q_SRC, 2), mont_unit(P_SRC, 3)])
        script.cmd("wait")
        script.check(2, s)
        script.check(3, s)

    script.comment("reset in mid-step, then a product right after it")
    script.lines.append("step %d 0 0 1 1 0 %d 2 1 0 %d 3" % (s, P_SRC, Q_SRC))
    script.cmd("reset 120")
    script.load(SEL_N0, [script.n0])
    script.load_value(2, rng.randrange(modulus), s)
    script.step(s, 0, 2, 1, [mont_unit(P_SRC, 2), mont_unit(P_SRC, 3)])
    script.cmd("wait")
    script.check(2, s)
    script.check(3, s)

    script.comment("abort while the stream stalls")
    script.load(0, [rng.getrandbits(WORD) for _ in range(64)])
    script.lines.append("step 64 1 0 1 1 1 %d %d 0 0 0 0" % (Q_SRC, STREAM))
    script.cmd("stall 400")
    script.cmd("abort 200")
    script.cmd("wait")
    script.cmd("flushstream")

    script.comment("clear zeroes every region, N and n0'")
    script.cmd("clear")
    script.regions = [[0] * 64 for _ in range(4)]
    script.modulus = [0] * 64
    script.n0 = 0
    for region in range(4):
        script.check(region, 64)
    script.check(SEL_N, 64)
    script.check(SEL_N0, 1)

    script.comment("products still run after the clear")
    modulus = modulus_setup(script, rng, 3)
    script.load_value(0, rng.randrange(modulus), 3)
    script.load_value(1, rng.randrange(modulus), 3)
    script.step(3, 0, 0, 1, [mont_unit(Q_SRC, 2), mont_unit(Q_SRC, 3)])
    script.cmd("wait")
    script.check(2, 3)
    script.check(3, 3)
    return script


def random_unit_pair(rng, plain):
    while True:
        en = [rng.random() < 0.7, rng.random() < 0.7]
        if any(en):
            break
    dst = rng.sample(range(4), 2)
    units = []
    for unit in range(2):
        bsrc = rng.choice([P_SRC, Q_SRC, ONE_SRC])
        units.append((int(en[unit]), plain, bsrc, dst[unit]) if en[unit] else OFF)
    return units


def random_cases(rng):
    script = Script("mont_random.txt")
    for block in range(12):
        s = rng.choice([1, 2, 3, 4, 6, 7, 11, 12, 13, 17])
        script.comment("random modular block %d at s = %d" % (block, s))
        modulus = modulus_setup(script, rng, s)
        for region in range(4):
            script.load_value(region, rng.randrange(modulus), s)
        for _ in range(rng.randrange(4, 12)):
            script.step(s, 0, rng.randrange(4), rng.randrange(4), random_unit_pair(rng, 0))
        script.cmd("wait")
        for region in range(4):
            script.check(region, s)

    for block in range(4):
        script.comment("random plain block %d" % block)
        for region in range(4):
            script.load(region, [rng.getrandbits(WORD) for _ in range(64)])
        for _ in range(rng.randrange(3, 6)):
            len_a = rng.randrange(1, 40)
            len_b = rng.randrange(1, min(32, 64 - len_a) + 1)
            script.step(len_a, len_b, rng.randrange(4), rng.randrange(4), random_unit_pair(rng, 1))
        script.cmd("wait")
        for region in range(4):
            script.check(region, 64)
    return script


HAZARD_TOPS = (0, 1, 2, 3, 15, 31, 63)  # top words at s = 1, 2, 3, 4, 16, 32 and 64


def hazard_modulus(script, rng):
    """A 64-word N whose top bit is set in the top word of every size the
    hazard script uses, so that hazard_operand values are below N at each."""
    words = [rng.getrandbits(WORD) for _ in range(64)]
    for k in HAZARD_TOPS:
        words[k] |= 1 << (WORD - 1)
    words[0] |= 1
    n0 = (-pow(words[0], -1, 1 << WORD)) % (1 << WORD)
    script.load(SEL_N, words)
    script.load(SEL_N0, [n0])
    return words


def hazard_operand(rng, modulus):
    words = [rng.getrandbits(WORD) for _ in range(64)]
    for k in HAZARD_TOPS:
        words[k] = rng.randrange(modulus[k])
    return words


def hazard_cases(rng):
    script = Script("mont_hazard.txt")
    modulus = hazard_modulus(script, rng)

    def fresh(regions):
        for region in regions:
            script.load(region, hazard_operand(rng, modulus))

    script.comment("a long product and then a short one on the same instance")
    for short in (1, 4, 32):
        fresh(range(4))
        script.step(64, 0, 0, 1, [mont_unit(Q_SRC, 2), OFF])
        script.step(short, 0, 0, 1, [mont_unit(Q_SRC, 3), OFF])
        script.cmd("wait")
        script.check(2, 64)
        script.check(3, short)

    script.comment("a long product and then a short one into the same region from the other instance")
    fresh(range(4))
    script.step(64, 0, 0, 1, [mont_unit(Q_SRC, 2), OFF])
    script.step(1, 0, 0, 1, [OFF, mont_unit(P_SRC, 2)])
    script.cmd("wait")
    script.check(2, 64)

    script.comment("a long product and then a short one that reads it through the bypass")
    fresh(range(4))
    script.step(64, 0, 0, 1, [mont_unit(Q_SRC, 2), mont_unit(P_SRC, 3)])
    script.step(2, 0, 2, 3, [mont_unit(Q_SRC, 0), OFF])
    script.cmd("wait")
    script.check(0, 2)
    script.check(2, 64)
    script.check(3, 64)

    script.comment("a modular product to the stream that stalls, then a product on the same instance")
    fresh(range(4))
    script.cmd("stall 400")
    script.step(16, 0, 0, 1, [mont_unit(Q_SRC, STREAM), OFF])
    stream_line = script.lines.pop()  # checked after the second step
    script.step(16, 0, 0, 1, [mont_unit(P_SRC, 3), OFF])
    script.lines.append(stream_line)
    script.check(3, 16)

    script.comment("bypass into the other instance, one instance idle, and a plain step after a modular one")
    fresh(range(4))
    script.step(16, 0, 0, 1, [mont_unit(Q_SRC, 2), mont_unit(P_SRC, 3)])
    script.step(16, 0, 3, 2, [mont_unit(Q_SRC, 0), mont_unit(P_SRC, 1)])
    script.step(16, 0, 1, 0, [OFF, mont_unit(Q_SRC, 2)])
    script.step(16, 0, 2, 1, [mont_unit(ONE_SRC, 3), OFF])
    script.step(16, 1, 3, 2, [OFF, (1, 1, P_SRC, 1)])
    script.cmd("wait")
    for region in range(4):
        script.check(region, 32 if region == 1 else 16)

    script.comment("abort swept over every cycle of a short step, each followed by a product")
    for delay in range(0, 56):
        fresh([0, 1])
        script.step(3, 0, 0, 1, [mont_unit(Q_SRC, 2), mont_unit(P_SRC, 3)])
        script.cmd("abort %d" % delay)
        script.step(3, 0, 0, 1, [mont_unit(P_SRC, 2), mont_unit(Q_SRC, 3)])
        script.cmd("wait")
        script.check(2, 3)
        script.check(3, 3)
    return script


def clear_cases(rng):
    script = Script("mont_clear.txt")
    held = (2, 2, 0, 1, [(1, 1, Q_SRC, 2), OFF])

    def fill(s):
        modulus = modulus_setup(script, rng, s)
        for region in range(4):
            script.load(region, [rng.getrandbits(WORD) for _ in range(64)])
            script.load_value(region, rng.randrange(modulus), s)
        return modulus

    def after():
        script.cmd("wait")
        for region in range(4):
            script.check(region, 64)
        script.check(SEL_N, 64)
        script.check(SEL_N0, 1)

    script.comment("clear of an idle pair right after mover reads, aborts with the pulse and in the clear")
    fill(16)
    script.step(16, 0, 0, 1, [mont_unit(Q_SRC, 2), mont_unit(P_SRC, 3)])
    script.cmd("wait")
    script.check(3, 16)
    script.clear_under(20, [0, 1, 2, 33, 63, 64], *held)
    after()

    script.comment("clear while both instances run a modular step")
    fill(16)
    script.lines.append("step " + Script.fields(16, 0, 0, 1, [mont_unit(Q_SRC, 2), mont_unit(P_SRC, 3)]))
    script.cmd("idle 120")
    script.clear_under(64, [5], *held)
    after()

    script.comment("clear while a plain product waits on a stalled stream")
    fill(4)
    script.cmd("stall 3000")
    script.lines.append("step " + Script.fields(64, 1, 0, 1, [(1, 1, Q_SRC, STREAM), OFF]))
    script.cmd("idle 200")
    script.clear_under(0, [10, 11, 12], *held)
    after()
    script.cmd("flushstream")

    script.comment("clear in the output passes of a long ladder step")
    fill(32)
    script.lines.append("step " + Script.fields(32, 0, 0, 1, [mont_unit(P_SRC, 0), mont_unit(P_SRC, 1)]))
    script.cmd("idle 1040")
    script.clear_under(1, [], *held)
    after()

    script.comment("products still run after the clears")
    modulus = modulus_setup(script, rng, 5)
    for region in range(2):
        script.load_value(region, rng.randrange(modulus), 5)
    script.step(5, 0, 0, 1, [mont_unit(Q_SRC, 2), mont_unit(Q_SRC, 3)])
    script.cmd("wait")
    script.check(2, 5)
    script.check(3, 5)
    return script


def plain_secret_cases(rng):
    script = Script("mont_secret_plain.txt")
    modulus_setup(script, rng, 1)
    full = (1 << (WORD * 64)) - 1

    script.comment("one-word B at every s, A from either stream, to a region while s + 1 words fit")
    for s in range(1, 64):
        a_value = rng.getrandbits(WORD * s) | (1 << (WORD * s - 1))
        b_value = rng.getrandbits(WORD) | 1
        if s in (1, 32, 63):
            a_value, b_value = (1 << (WORD * s)) - 1, MASK
        a_region, b_region, dst = rng.sample(range(4), 3)
        script.load_value(a_region, a_value, s)
        script.load_value(b_region, b_value, 1)
        if s % 2:
            units = [OFF, (1, 1, P_SRC, dst)]
            p_region, q_region = b_region, a_region
        else:
            units = [(1, 1, Q_SRC, dst), OFF]
            p_region, q_region = a_region, b_region
        script.step(s, 1, p_region, q_region, units)
        script.cmd("wait")
        script.check(dst, s + 1)

    script.comment("one-word B at s = 64 to the stream, 65 words, with random backpressure")
    for unit, (a_value, b_value) in enumerate([(rng.getrandbits(WORD * 64), rng.getrandbits(WORD)),
                                               (full, MASK)]):
        script.load_value(0, a_value, 64)
        script.load_value(1, b_value, 1)
        if unit == 0:
            script.step(64, 1, 0, 1, [(1, 1, Q_SRC, STREAM), OFF])
        else:
            script.step(64, 1, 1, 0, [OFF, (1, 1, P_SRC, STREAM)])
    script.comment("the same with the stream held off as the output pass starts")
    script.load_value(2, rng.getrandbits(WORD * 64), 64)
    script.load_value(3, rng.getrandbits(WORD), 1)
    script.cmd("stall 300")
    script.step(64, 1, 2, 3, [(1, 1, Q_SRC, STREAM), OFF])

    script.comment("h x h words into a region for every h up to 32")
    for h in range(1, 33):
        a_region, b_region, dst = rng.sample(range(4), 3)
        a_value = rng.getrandbits(WORD * h)
        b_value = rng.getrandbits(WORD * h)
        if h in (1, 16, 32):
            a_value = b_value = (1 << (WORD * h)) - 1
        script.load_value(a_region, a_value, h)
        script.load_value(b_region, b_value, h)
        if h % 2:
            script.step(h, h, a_region, b_region, [(1, 1, Q_SRC, dst), OFF])
        else:
            script.step(h, h, b_region, a_region, [OFF, (1, 1, P_SRC, dst)])
        script.cmd("wait")
        script.check(dst, 2 * h)
    return script


LADDER_SIZES = (1, 2, 8, 11, 16, 17, 33, 64)


def ladder_cases(rng):
    script = Script("mont_ladder.txt")
    for s in LADDER_SIZES:
        modulus = modulus_setup(script, rng, s)
        r = 1 << (WORD * s)
        base = rng.randrange(2, modulus)
        count = 6 if s == 64 else 10 if s > 16 else 16
        # Both bit values among the measured steps
        while True:
            bits = [rng.getrandbits(1) for _ in range(count)]
            if 0 in bits[:-1] and 1 in bits[:-1]:
                break
        script.comment("ladder at s = %d, bits %s" % (s, "".join(str(b) for b in bits)))
        script.load_value(0, r % modulus, s)
        script.load_value(1, base * r % modulus, s)
        for bit in bits:
            bsrc = Q_SRC if bit else P_SRC
            script.step(s, 0, 0, 1, [mont_unit(bsrc, 0), mont_unit(bsrc, 1)])
        script.cmd("measure ladder %d %d" % (s, count))
        script.cmd("wait")
        script.check(0, s)
        script.check(1, s)

        exponent = int("".join(str(b) for b in bits), 2)
        assert value_of(script.regions[0][:s]) == pow(base, exponent, modulus) * r % modulus
        assert value_of(script.regions[1][:s]) == pow(base, exponent + 1, modulus) * r % modulus
    return script


def main():
    rng = random.Random(SEED)
    folder = os.path.join(os.path.dirname(os.path.abspath(__file__)), "cases")
    scripts = [modular_cases(rng), plain_cases(rng), control_cases(rng), random_cases(rng),
               hazard_cases(rng), clear_cases(random.Random(SEED + 1)),
               plain_secret_cases(random.Random(SEED + 2)), ladder_cases(random.Random(SEED + 3))]
    for script in scripts:
        script.write(folder)


if __name__ == "__main__":
    main()
