"""Scalar CA-SCL written path by path from the decoding rules, for cross-checks."""

PM_MAX = 1023
SPC_FORKS = 2


def sat(value):
    return max(-127, min(127, value))


def f(a, b):
    magnitude = min(abs(a), abs(b))
    return -magnitude if (a < 0) != (b < 0) else magnitude


def transform(bits):
    x = list(bits)
    half = 1
    while half < len(x):
        for start in range(0, len(x), 2 * half):
            for i in range(start, start + half):
                x[i] ^= x[i + half]
        half *= 2
    return x


def copy_path(path):
    """Deep copy of a path, whose values are ints, lists of ints and dicts of them."""
    copied = {}
    for name, value in path.items():
        if isinstance(value, dict):
            copied[name] = {key: list(item) for key, item in value.items()}
        elif isinstance(value, list):
            copied[name] = list(value)
        else:
            copied[name] = value
    return copied


def smallest_first(magnitudes):
    return sorted(range(len(magnitudes)), key=lambda i: (magnitudes[i], i))


def lowest_two(magnitudes):
    order = smallest_first(magnitudes)
    return order[0], order[1]


FLIP_ENTRIES = 8


def best_discarded(children, list_size):
    """min(kept[a], alt[b]) of two ordered child lists, with a + b = L and entry L of either invalid."""
    key = lambda child: (child[0], child[1], child[2])
    kept = sorted((child for child in children if child[1] == 0), key=key)
    alt = sorted((child for child in children if child[1] == 1), key=key)
    a = sum(1 for child in sorted(children, key=key)[:list_size] if child[1] == 0)
    b = list_size - a
    split = [side[index] for side, index in ((kept, a), (alt, b)) if index < min(len(side), list_size)]
    return min(split, key=key) if split else None


def decode(code, llr, list_size, leaves, early_stop, mask, flips=0):
    """Decode with up to flips retries. The result is the last attempt's, with its number and the candidates.

    attempts holds the outcome of every attempt, so one run answers every smaller flips value.
    saturated holds the fork steps of attempt 0 whose best discarded child was saturated.
    """
    result, candidates, saturated = decode_attempt(code, llr, list_size, leaves, early_stop, mask, None)
    # the eight smallest (gap, step) pairs, which the list's insertion keeps
    flip_list = sorted(candidates)[:FLIP_ENTRIES]
    attempts = [result]
    while result["status"] != 0 and len(attempts) <= flips and len(attempts) <= len(flip_list):
        result, _, _ = decode_attempt(code, llr, list_size, leaves, early_stop, mask, flip_list[len(attempts) - 1][1])
        attempts.append(result)
    for attempt, outcome in enumerate(attempts):
        outcome["attempt"] = attempt
        outcome["flip_list"] = flip_list
    result = dict(result, attempts=attempts, saturated=saturated)
    return result


def decode_attempt(code, llr, list_size, leaves, early_stop, mask, retry_step):
    n_log = code.n_log
    ranks = {int(p): r for r, p in enumerate(code.info_positions)}
    paths = [{"pm": 0, "failed": False, "alpha": {n_log: [int(v) for v in llr]}, "left": {},
              "u": [0] * code.n_size, "syndrome": code.init_syndrome}]
    stop_bit = None
    fork_count = 0
    candidates = []
    saturated = []

    def select(children):
        nonlocal fork_count
        children.sort(key=lambda child: (child[0], child[1], child[2]))
        if retry_step is None and len(children) > list_size:
            discarded = best_discarded(children, list_size)
            if discarded[0] < PM_MAX:
                candidates.append((discarded[0] - children[list_size - 1][0], fork_count))
            else:
                saturated.append(fork_count)
        if fork_count == retry_step:
            chosen = children[-list_size:]
        else:
            chosen = children[:list_size]
        fork_count += 1
        result = []
        for pm, kind, position, word in chosen:
            path = copy_path(paths[position])
            path["pm"] = pm
            path["word"] = word
            result.append(path)
        best = result[0]["pm"]
        for path in result:
            path["pm"] -= best
        return result

    for cls, first, size in code.schedule(leaves):
        stage = size.bit_length() - 1
        for path in paths:
            for t in range(n_log - 1, stage - 1, -1):
                if first % (1 << t):
                    continue
                parent = path["alpha"][t + 1]
                half = 1 << t
                if (first >> t) & 1:
                    left = path["left"][t]
                    path["alpha"][t] = [sat(parent[half + i] + (-parent[i] if left[i] else parent[i]))
                                        for i in range(half)]
                else:
                    path["alpha"][t] = [f(parent[i], parent[half + i]) for i in range(half)]

        def leaf(path):
            return path["alpha"][stage]

        if cls == "R0":
            for path in paths:
                path["pm"] = min(PM_MAX, path["pm"] + sum(-a for a in leaf(path) if a < 0))
                path["word"] = [0] * size
        elif cls == "BIT":
            children = []
            for i, path in enumerate(paths):
                a = leaf(path)[0]
                hard = int(a < 0)
                children += [(path["pm"], 0, i, [hard]), (min(PM_MAX, path["pm"] + abs(a)), 1, i, [1 - hard])]
            paths = select(children)
        elif cls == "REP":
            children = []
            for i, path in enumerate(paths):
                cost0 = sum(-a for a in leaf(path) if a < 0)
                cost1 = sum(a for a in leaf(path) if a >= 0)
                value = 0 if cost0 <= cost1 else 1
                children += [(min(PM_MAX, path["pm"] + min(cost0, cost1)), 0, i, [value] * size),
                             (min(PM_MAX, path["pm"] + max(cost0, cost1)), 1, i, [1 - value] * size)]
            paths = select(children)
        elif cls == "SPC":
            for path in paths:
                alpha = leaf(path)
                path["word"] = [int(a < 0) for a in alpha]
                path["order"] = smallest_first([abs(a) for a in alpha])
            for step in range(SPC_FORKS):
                children = []
                for i, path in enumerate(paths):
                    magnitudes = [abs(a) for a in leaf(path)]
                    word = path["word"]
                    i1, flip = path["order"][0], path["order"][step + 1]
                    pm = path["pm"]
                    if step == 0:
                        odd = sum(word) % 2 == 1
                        word[i1] ^= int(odd)
                        kept_pm = pm + (magnitudes[i1] if odd else 0)
                        alt_pm = pm + magnitudes[flip] + (0 if odd else magnitudes[i1])
                    else:
                        flipped = word[i1] != int(leaf(path)[i1] < 0)
                        kept_pm = pm
                        alt_pm = pm + magnitudes[flip] + (-magnitudes[i1] if flipped else magnitudes[i1])
                    alt = list(word)
                    alt[i1] ^= 1
                    alt[flip] ^= 1
                    children += [(min(PM_MAX, kept_pm), 0, i, list(word)), (min(PM_MAX, alt_pm), 1, i, alt)]
                paths = select(children)
        elif cls == "R1":
            for path in paths:
                path["word"] = [int(a < 0) for a in leaf(path)]
            for step in range(2):
                children = []
                for i, path in enumerate(paths):
                    magnitudes = [abs(a) for a in leaf(path)]
                    flip = lowest_two(magnitudes)[step]
                    alt = list(path["word"])
                    alt[flip] ^= 1
                    children += [(path["pm"], 0, i, list(path["word"])),
                                 (min(PM_MAX, path["pm"] + magnitudes[flip]), 1, i, alt)]
                paths = select(children)

        final = 0
        for path in paths:
            u_word = transform(path["word"])
            path["u"][first : first + size] = u_word
            for offset in range(size):
                if not code.frozen[first + offset]:
                    rank = ranks[first + offset]
                    final |= int(code.final_mask[rank])
                    if u_word[offset]:
                        path["syndrome"] ^= int(code.columns[rank])
        if early_stop and final:
            for path in paths:
                if (path["syndrome"] ^ mask) & final:
                    path["failed"] = True
            if all(path["failed"] for path in paths):
                stop_bit = first + size - 1
                break

        for path in paths:
            beta = path["word"]
            t = stage
            while t < n_log and (first >> t) & 1:
                left = path["left"][t]
                beta = [left[i] ^ beta[i] for i in range(len(beta))] + beta
                t += 1
            if t < n_log:
                path["left"][t] = beta

    failed = [path["failed"] for path in paths]
    if stop_bit is not None:
        return {"status": 2, "stop_bit": stop_bit, "failed": failed}, candidates, saturated
    metrics = [path["pm"] for path in paths]
    matching = [(pm, index) for index, pm in enumerate(metrics) if paths[index]["syndrome"] == mask]
    if not matching:
        return {"status": 1, "pm": metrics, "failed": failed}, candidates, saturated
    pm, winner = min(matching)
    assert not paths[winner]["failed"], "a failed path matched"
    others = [other for index, other in enumerate(metrics) if index != winner]
    gap = max(0, min(PM_MAX, min(others) - pm)) if others else PM_MAX
    return {"status": 0, "u": paths[winner]["u"], "pm_gap": gap, "pm": metrics, "failed": failed}, candidates, saturated
