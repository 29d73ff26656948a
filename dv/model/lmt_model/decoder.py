"""Fixed-point CA-SCL decoder, vectorized over frames and list paths."""

from dataclasses import dataclass, field

import numpy as np

from . import construct, encode

LLR_MAX = 127
PM_MAX = 1023
SPC_FORKS = 2

CRC_OK = 0
CRC_FAIL = 1
EARLY_TERMINATED = 2

INVALID_KEY = 1 << 20

FLIPS_MAX = 8
FLIP_ENTRIES = 8
NO_GAP = PM_MAX + 1


@dataclass
class DecodeResult:
    status: np.ndarray
    payload: np.ndarray
    u: np.ndarray
    pm_gap: np.ndarray
    pm: np.ndarray
    valid: np.ndarray
    failed: np.ndarray
    winner: np.ndarray
    syndrome: np.ndarray
    stop_bit: np.ndarray
    trace: list = field(default_factory=list)
    attempt: np.ndarray = None
    flip_list: list = None
    attempt_traces: list = None


def f_minsum(a, b):
    magnitude = np.minimum(np.abs(a), np.abs(b))
    return np.where((a < 0) ^ (b < 0), -magnitude, magnitude).astype(np.int16)


def g_sat(a, b, u):
    value = np.where(u.astype(bool), b - a, b + a)
    return np.clip(value, -LLR_MAX, LLR_MAX).astype(np.int16)


def sat_pm(value):
    return np.minimum(value, PM_MAX)


def gather(array, parent):
    """Reorder array [frames, L, ...] by parent list positions [frames, L]."""
    frames, list_size = parent.shape
    flat = (parent + np.arange(frames)[:, None] * list_size).ravel()
    rows = array.reshape((frames * list_size,) + array.shape[2:])
    return np.take(rows, flat, axis=0).reshape(array.shape)


class _State:
    def __init__(self, frames, list_size, n_log):
        self.frames = frames
        self.list_size = list_size
        self.pm = np.zeros((frames, list_size), dtype=np.int32)
        self.valid = np.zeros((frames, list_size), dtype=bool)
        self.valid[:, 0] = True
        self.alpha = [None] * n_log
        self.beta_left = [None] * n_log

    def reorder(self, parent, stage, extra):
        for t in range(stage, len(self.alpha)):
            if self.alpha[t] is not None:
                self.alpha[t] = gather(self.alpha[t], parent)
            if self.beta_left[t] is not None:
                self.beta_left[t] = gather(self.beta_left[t], parent)
        return [gather(item, parent) for item in extra]


def _select(state, kept_pm, alt_pm, debug, worst=None):
    """One fork step: the first L children by key, renormalized.

    Frames where worst is set keep the L worst valid children instead, still in
    ascending key order. Returns the parents, the kinds and every child key in
    ascending order.
    """
    frames, list_size = state.pm.shape
    position = np.arange(list_size)
    kept_key = (kept_pm.astype(np.int64) * 2) * list_size + position
    alt_key = (alt_pm.astype(np.int64) * 2 + 1) * list_size + position
    keys = np.concatenate([kept_key, alt_key], axis=1)
    valid2 = np.concatenate([state.valid, state.valid], axis=1)
    keys = np.where(valid2, keys, INVALID_KEY + np.arange(2 * list_size))

    ranked = np.argsort(keys, axis=1)
    order = ranked[:, :list_size]
    if worst is not None and worst.any():
        start = np.maximum(valid2.sum(axis=1) - list_size, 0)
        tail = np.take_along_axis(ranked, start[:, None] + position, axis=1)
        order = np.where(worst[:, None], tail, order)
    chosen = np.take_along_axis(keys, order, axis=1)
    parent = order % list_size
    kind = (order // list_size).astype(np.uint8)
    valid = chosen < INVALID_KEY
    child_pm = np.where(kind == 0, np.take_along_axis(kept_pm, parent, 1), np.take_along_axis(alt_pm, parent, 1))
    child_pm = np.where(valid, child_pm, 0)

    best = np.where(valid[:, :1], child_pm[:, :1], 0)
    renormalized = np.where(valid, child_pm - best, 0).astype(np.int32)

    if debug:
        pairs = np.where(valid, parent * 2 + kind, -1 - position[None, :])
        assert all(len(set(row)) == list_size for row in pairs.tolist()), "survivors not distinct"
        assert (np.take_along_axis(state.valid, parent, 1) | ~valid).all(), "child of an invalid path"
        for before, after, ok in zip(child_pm, renormalized, valid):
            count = int(ok.sum())
            assert (np.diff(before[:count]) >= 0).all(), "survivors out of key order"
            assert (np.diff(after[:count]) >= 0).all() and (after[:count] >= 0).all(), "renormalization reordered"
            assert ok[:count].all() and not ok[count:].any(), "invalid survivor before a valid one"

    state.pm = renormalized
    state.valid = valid
    return parent, kind, np.take_along_axis(keys, ranked, axis=1)


def _step_gap(sorted_keys, list_size):
    """Candidate gap of a fork step per frame, NO_GAP where the step records nothing."""
    discarded = sorted_keys[:, list_size]
    worst_kept = sorted_keys[:, list_size - 1]
    discarded_pm = discarded // (2 * list_size)
    gap = discarded_pm - worst_kept // (2 * list_size)
    records = (discarded < INVALID_KEY) & (discarded_pm < PM_MAX)
    return np.where(records, gap, NO_GAP)


def _insert(gaps, steps, gap, step):
    """Candidate list update: gap goes after every entry whose gap is <= its own."""
    index = np.arange(FLIP_ENTRIES)
    position = (gaps <= gap[:, None]).sum(axis=1)
    insert = (gap < NO_GAP) & (position < FLIP_ENTRIES)
    before = index[None, :] < position[:, None]
    here = index[None, :] == position[:, None]
    shifted_gaps = np.concatenate([gaps[:, :1], gaps[:, :-1]], axis=1)
    shifted_steps = np.concatenate([steps[:, :1], steps[:, :-1]], axis=1)
    new_gaps = np.where(before, gaps, np.where(here, gap[:, None], shifted_gaps))
    new_steps = np.where(before, steps, np.where(here, step, shifted_steps))
    return np.where(insert[:, None], new_gaps, gaps), np.where(insert[:, None], new_steps, steps)


def decode(code, llr, list_size=1, leaves="bit", early_stop=False, mask=0, trace=False, debug=False, flips=0):
    """Decode internal LLRs d [frames, N]. mask is the syndrome mask (int or [frames]).

    With flips > 0 a frame that fails is decoded again, up to flips times, with the
    survivors of one candidate fork step reversed in each retry. Every field
    describes the frame's last attempt, and attempt holds its number.
    flip_list holds each frame's (gap, step) candidates of attempt 0.
    attempt_traces[t] is the trace of attempt t over the frames that ran it
    (those with attempt >= t), in frame order.
    """
    d = np.atleast_2d(np.asarray(llr, dtype=np.int16))
    frames, n_size = d.shape
    if n_size != code.n_size:
        raise ValueError("LLR count differs from N")
    if list_size not in (1, 2, 4, 8):
        raise ValueError("list size must be 1, 2, 4 or 8")
    if not 0 <= flips <= FLIPS_MAX:
        raise ValueError("flips must be 0 to 8")
    target = np.broadcast_to(np.asarray(mask, dtype=np.int64), (frames,))

    result, gaps, steps = _attempt(code, d, list_size, leaves, early_stop, target, trace, debug, None)
    count = (gaps < NO_GAP).sum(axis=1)
    result.attempt = np.zeros(frames, dtype=np.int32)
    result.flip_list = [list(zip(gaps[f, : count[f]].tolist(), steps[f, : count[f]].tolist()))
                        for f in range(frames)]
    result.attempt_traces = [result.trace] if trace else None
    if flips:
        result.trace = [dict(entry) for entry in result.trace]

    failing = result.status != CRC_OK
    for attempt in range(1, flips + 1):
        rows = np.nonzero(failing & (count >= attempt))[0]
        if not len(rows):
            break
        retry, _, _ = _attempt(code, d[rows], list_size, leaves, early_stop, target[rows], trace, debug,
                               steps[rows, attempt - 1])
        _overwrite(result, retry, rows)
        result.attempt[rows] = attempt
        failing = np.zeros(frames, dtype=bool)
        failing[rows] = retry.status != CRC_OK
        if trace:
            result.attempt_traces.append(retry.trace)
    return result


RESULT_ROWS = ("status", "payload", "u", "pm_gap", "pm", "valid", "failed", "winner", "syndrome", "stop_bit")


def _overwrite(result, retry, rows):
    """Replace the rows of frames that ran a retry by the retry's."""
    for name in RESULT_ROWS:
        getattr(result, name)[rows] = getattr(retry, name)
    for entry, retry_entry in zip(result.trace, retry.trace):
        for name, value in retry_entry.items():
            if isinstance(value, np.ndarray):
                entry[name] = entry[name].copy()
                entry[name][rows] = value


def _attempt(code, d, list_size, leaves, early_stop, target, trace, debug, retry_step):
    """One decode from the first step. retry_step [frames] names each frame's reversed fork step.

    Without retry_step this is attempt 0, and it also returns the candidate list
    (gaps and steps [frames, FLIP_ENTRIES], unused entries at NO_GAP).
    """
    frames, n_size = d.shape
    n_log = code.n_log
    schedule = code.schedule(leaves)
    target = target[:, None]

    info_rank = np.cumsum(~code.frozen) - 1
    state = _State(frames, list_size, n_log)
    syndrome = np.full((frames, list_size), code.init_syndrome, dtype=np.int64)
    failed = np.zeros((frames, list_size), dtype=bool)
    terminated = np.zeros(frames, dtype=bool)
    stop_bit = np.full(frames, -1, dtype=np.int32)
    leaf_words = []
    leaf_parents = []
    steps = []
    fork_count = 0
    flip_gaps = np.full((frames, FLIP_ENTRIES), NO_GAP, dtype=np.int64)
    flip_steps = np.zeros((frames, FLIP_ENTRIES), dtype=np.int64)

    def record(entry):
        if trace:
            steps.append(entry)

    for leaf_index, (cls, first, size) in enumerate(schedule):
        stage = size.bit_length() - 1

        # descend to the leaf
        top = n_log - 1 if first == 0 else min((first & -first).bit_length() - 1, n_log - 1)
        for t in range(top, stage - 1, -1):
            if t + 1 == n_log:
                parent_llr = d[:, None, :]
            else:
                parent_llr = state.alpha[t + 1]
            half = 1 << t
            left = parent_llr[..., :half]
            right = parent_llr[..., half:]
            if (first >> t) & 1:
                value = g_sat(left, right, state.beta_left[t])
            else:
                value = f_minsum(left, right)
            state.alpha[t] = np.broadcast_to(value, (frames, list_size, half)).copy()
        if stage < n_log:
            alpha = state.alpha[stage]
        else:
            # the whole tree is one leaf, so its LLRs are the channel LLRs
            alpha = np.broadcast_to(d[:, None, :], (frames, list_size, n_size)).copy()
        leaf_llr = alpha.copy() if trace else None
        magnitude = np.abs(alpha).astype(np.int32)
        hard = (alpha < 0).astype(np.uint8)
        parent_total = None

        def fork(kept_pm, alt_pm, kept_word, alt_word, fork_step):
            nonlocal parent_total, alpha, magnitude, hard, fork_count, flip_gaps, flip_steps
            worst = None if retry_step is None else retry_step == fork_count
            parent, kind, ranked = _select(state, kept_pm, alt_pm, debug, worst)
            if retry_step is None:
                # a job that has stopped records nothing
                gap = np.where(terminated, NO_GAP, _step_gap(ranked, list_size))
                flip_gaps, flip_steps = _insert(flip_gaps, flip_steps, gap, fork_count)
            fork_count += 1
            kept_word, alt_word, alpha, magnitude, hard = state.reorder(
                parent, stage, [kept_word, alt_word, alpha, magnitude, hard])
            parent_total = parent if parent_total is None else np.take_along_axis(parent_total, parent, 1)
            word = np.where(kind[..., None] == 1, alt_word, kept_word)
            record({"leaf": leaf_index, "class": cls, "first": first, "size": size, "fork": fork_step,
                    "parent": parent.copy(), "kind": kind.copy(),
                    "bit": word[..., -1].copy() if cls == construct.BIT else None,
                    "pm": state.pm.copy(), "valid": state.valid.copy(),
                    "failed": np.take_along_axis(failed, parent_total, 1) & state.valid})
            return word

        # leaf decisions
        if cls == construct.R0:
            penalty = np.where(alpha < 0, magnitude, 0).sum(axis=-1)
            state.pm = sat_pm(state.pm + penalty)
            beta = np.zeros((frames, list_size, size), dtype=np.uint8)
        elif cls == construct.BIT:
            beta = fork(state.pm, sat_pm(state.pm + magnitude[..., 0]), hard, 1 - hard, 0)
        elif cls == construct.REP:
            cost0 = np.where(alpha < 0, magnitude, 0).sum(axis=-1)
            cost1 = np.where(alpha >= 0, magnitude, 0).sum(axis=-1)
            ones = cost1 < cost0
            kept = np.broadcast_to(ones[..., None], alpha.shape).astype(np.uint8)
            beta = fork(sat_pm(state.pm + np.minimum(cost0, cost1)), sat_pm(state.pm + np.maximum(cost0, cost1)),
                        kept, 1 - kept, 0)
        elif cls == construct.SPC:
            # i1 carries the parity, so every alternative flips its own bit and i1 together
            odd = (hard.sum(axis=-1) & 1).astype(bool)
            for fork_step in range(SPC_FORKS):
                order = np.argsort(magnitude, axis=-1, kind="stable")
                i1 = order[..., :1]
                flip = order[..., fork_step + 1 : fork_step + 2]
                m1 = np.take_along_axis(magnitude, i1, -1)[..., 0]
                m = np.take_along_axis(magnitude, flip, -1)[..., 0]
                if fork_step == 0:
                    word = hard.copy()
                    np.put_along_axis(word, i1, np.take_along_axis(hard, i1, -1) ^ odd[..., None], -1)
                    kept_pm = sat_pm(state.pm + np.where(odd, m1, 0))
                    alt_pm = sat_pm(state.pm + np.where(odd, m, m1 + m))
                else:
                    flipped = (np.take_along_axis(word, i1, -1) != np.take_along_axis(hard, i1, -1))[..., 0]
                    kept_pm = state.pm
                    alt_pm = sat_pm(state.pm + np.where(flipped, m - m1, m + m1))
                alt = word.copy()
                np.put_along_axis(alt, i1, 1 - np.take_along_axis(alt, i1, -1), -1)
                np.put_along_axis(alt, flip, 1 - np.take_along_axis(alt, flip, -1), -1)
                word = fork(kept_pm, alt_pm, word, alt, fork_step)
            beta = word
        elif cls == construct.R1:
            word = hard.copy()
            for fork_step in range(2):
                order = np.argsort(magnitude, axis=-1, kind="stable")
                flip = order[..., fork_step : fork_step + 1]
                m = np.take_along_axis(magnitude, flip, -1)[..., 0]
                alt = word.copy()
                np.put_along_axis(alt, flip, 1 - np.take_along_axis(alt, flip, -1), -1)
                word = fork(state.pm, sat_pm(state.pm + m), word, alt, fork_step)
            beta = word
        else:
            raise ValueError(cls)

        # traceback log and syndrome
        u_word = beta if size == 1 else encode.polar_transform(beta)
        leaf_words.append(u_word)
        leaf_parents.append(parent_total)
        if parent_total is not None:
            syndrome = np.take_along_axis(syndrome, parent_total, 1)
            failed = np.take_along_axis(failed, parent_total, 1) & state.valid
        info = np.nonzero(~code.frozen[first : first + size])[0]
        if len(info):
            ranks = info_rank[first + info]
            contribution = np.where(u_word[..., info].astype(bool), code.columns[ranks], 0)
            syndrome ^= np.bitwise_xor.reduce(contribution, axis=-1)
            final = int(np.bitwise_or.reduce(code.final_mask[ranks]))
            # failed paths stay in the list, so early_stop changes nothing but the status
            if early_stop and final:
                failed |= state.valid & (((syndrome ^ target) & final) != 0)
                stopping = ~terminated & ~(state.valid & ~failed).any(axis=1)
                stop_bit[stopping] = first + size - 1
                terminated |= stopping
        record({"leaf": leaf_index, "class": cls, "first": first, "size": size, "fork": None,
                "pm": state.pm.copy(), "valid": state.valid.copy(), "failed": failed.copy(),
                "syndrome": syndrome.copy(), "llr": leaf_llr})

        # partial sums up the tree
        t = stage
        while t < n_log and (first >> t) & 1:
            beta = np.concatenate([state.beta_left[t] ^ beta, beta], axis=-1)
            t += 1
        if t < n_log:
            state.beta_left[t] = beta

    result = _finish(code, state, syndrome, failed, target, terminated, stop_bit, leaf_words, leaf_parents, schedule,
                     steps)
    return result, flip_gaps, flip_steps


def _finish(code, state, syndrome, failed, target, terminated, stop_bit, leaf_words, leaf_parents, schedule, steps):
    frames, list_size = state.pm.shape
    match = state.valid & (syndrome == target)
    position = np.arange(list_size)
    key = np.where(match, state.pm.astype(np.int64) * list_size + position, INVALID_KEY)
    winner = np.argmin(key, axis=1)
    found = match.any(axis=1)
    first_valid = np.argmax(state.valid, axis=1)
    winner = np.where(found, winner, first_valid)

    winner_pm = state.pm[np.arange(frames), winner]
    others = state.valid & (position[None, :] != winner[:, None])
    best_other = np.where(others, state.pm, INVALID_KEY).min(axis=1)
    gap = np.where(others.any(axis=1), np.clip(best_other - winner_pm, 0, PM_MAX), PM_MAX)
    gap = np.where(found, gap, 0)

    status = np.where(terminated, EARLY_TERMINATED, np.where(found, CRC_OK, CRC_FAIL))

    # trace the chosen path back through the leaf log
    u = np.zeros((frames, code.n_size), dtype=np.uint8)
    pointer = winner.copy()
    rows = np.arange(frames)
    for (cls, first, size), word, parent in zip(reversed(schedule), reversed(leaf_words), reversed(leaf_parents)):
        u[:, first : first + size] = word[rows, pointer]
        if parent is not None:
            pointer = parent[rows, pointer]
    payload = np.where(terminated[:, None], 0, u[:, code.payload_map]).astype(np.uint8)

    return DecodeResult(status=status, payload=payload, u=u, pm_gap=gap.astype(np.int32),
                        pm=state.pm, valid=state.valid, failed=failed, winner=winner,
                        syndrome=syndrome[rows, winner], stop_bit=stop_bit, trace=steps)
