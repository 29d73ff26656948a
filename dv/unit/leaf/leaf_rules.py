"""Leaf reductions and fork steps written from the decoding rules."""

LEAF_MAX = 32
MINS = 3
SUM_MAX = 4095
PM_MAX = 1023
R0, BIT, REP, SPC, R1 = range(5)
CLASS_NAMES = ["R0", "BIT", "REP", "SPC", "R1"]


def reduce_leaf(alpha):
    """Hard decisions, P0 and P1 (saturated) and the three smallest magnitudes of one leaf."""
    magnitude = [abs(value) for value in alpha]
    order = sorted(range(len(alpha)), key=lambda index: (magnitude[index], index))[:MINS]
    return {
        "hard": [int(value < 0) for value in alpha],
        "sum_neg": min(SUM_MAX, sum(m for m, value in zip(magnitude, alpha) if value < 0)),
        "sum_pos": min(SUM_MAX, sum(m for m, value in zip(magnitude, alpha) if value >= 0)),
        "mag": [magnitude[index] for index in order],
        "pos": order,
    }


def bits_word(bits):
    return sum(int(bit) << index for index, bit in enumerate(bits))


def leaf_step(cls, size, step, red, word):
    """Kept and alternative words and PM amounts of one fork step, from the rules."""
    mask = (1 << min(size, LEAF_MAX)) - 1
    hard = bits_word(red["hard"][:size]) if size <= LEAF_MAX else 0
    m1, m2, m3 = (red["mag"] + [0, 0, 0])[:3]
    i1, i2, i3 = (red["pos"] + [0, 0, 0])[:3]
    if cls == R0:
        return {"forks": 0, "last": 1, "kept_word": 0, "kept_add": red["sum_neg"]}
    if cls == BIT:
        return {"forks": 1, "last": 1, "kept_word": hard, "alt_word": hard ^ 1, "kept_add": 0, "alt_add": m1}
    if cls == REP:
        p0, p1 = red["sum_neg"], red["sum_pos"]
        ones = p0 > p1
        return {"forks": 1, "last": 1, "kept_word": mask if ones else 0, "alt_word": 0 if ones else mask,
                "kept_add": min(p0, p1), "alt_add": max(p0, p1)}
    if cls == SPC:
        if step == 0:
            odd = bin(hard).count("1") & 1
            kept = hard ^ (odd << i1)
            return {"forks": 1, "last": 0, "kept_word": kept, "alt_word": kept ^ (1 << i1) ^ (1 << i2),
                    "kept_add": m1 if odd else 0, "alt_add": m2 if odd else m1 + m2}
        flipped = ((word >> i1) & 1) != ((hard >> i1) & 1)
        return {"forks": 1, "last": 1, "kept_word": word, "alt_word": word ^ (1 << i1) ^ (1 << i3),
                "kept_add": 0, "alt_add": m3 - m1 if flipped else m3 + m1}
    if cls == R1:
        base = hard if step == 0 else word
        flip = i1 if step == 0 else i2
        return {"forks": 1, "last": step, "kept_word": base, "alt_word": base ^ (1 << flip),
                "kept_add": 0, "alt_add": m1 if step == 0 else m2}
    raise ValueError(cls)
