#!/usr/bin/env python3
"""Cycle model of the ilv = 1 row gather of rate recovery, outside every make target.

A tail runs from the cycle in which the loaded count covers the last beat to the cycle after the last
read. The uplink fetch raises that count 2 + m cycles after the beat, where m is the beat's largest
number of LLRs in one bank (four for the last beat at E = 8,192).
"""

import argparse
import heapq
import itertools
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[3] / "dv" / "model"))
from lmt_model import construct, tables  # noqa: E402

LANES = 8
WIDE_LANES = 16
WIDE_N_MIN = 512
BANKS = 8
E_MAX = 8192
CH_ROW = 64


def triangle(e_size):
    """Side T, row lengths, row start t, and row, column and load index of every t."""
    side = 0
    while side * (side + 1) // 2 < e_size:
        side += 1
    full = side - np.arange(side)
    row_start = np.concatenate([[0], np.cumsum(full)[:-1]])
    row_len = np.clip(e_size - row_start, 0, full)
    col_len = np.array([(row_len > c).sum() for c in range(side)])
    col_start = np.concatenate([[0], np.cumsum(col_len)[:-1]])
    t = np.arange(e_size)
    row = np.searchsorted(row_start, t, side="right") - 1
    col = t - row_start[row]
    load = col_start[col] + row
    return side, row_len, row_start, row, col, load


def bank_of(tri):
    return (tri[3] + tri[4]) % BANKS


def ready_cycle(need):
    """First cycle in which `need` LLRs are loaded, at eight a cycle from cycle 0."""
    return (need + LANES - 1) // LANES - 1


def arrivals(e_size, tri, load_kind):
    """Cycle from which each t can be read, and the cycle in which the last beat can be read."""
    load = tri[5]
    if load_kind == "unit":
        return ready_cycle(load + 1), ready_cycle(e_size)

    # the fetch writes one LLR per bank a cycle and holds the next beat meanwhile
    by_load = np.empty(e_size, dtype=np.int64)
    by_load[load] = np.arange(e_size)
    bank_by_load = bank_of(tri)[by_load]
    beats = (e_size + LANES - 1) // LANES
    cycles = [np.bincount(bank_by_load[LANES * j:LANES * j + LANES], minlength=BANKS).max() for j in range(beats)]
    beat_ready = np.cumsum(cycles) - 1
    return beat_ready[load // LANES], int(beat_ready[-1])


def channel_rows(e_size, n_size):
    """Channel memory row of the position that each t goes to."""
    return tables.subblock_map(n_size)[np.arange(e_size) % n_size] // CH_ROW


def split_first_copies(ts, e_size, n_size):
    first = [t for t in ts if t >= e_size - n_size]
    rest = [t for t in ts if t < e_size - n_size]
    return [part for part in (first, rest) if part]


def walk_today(e_size, n_size, tri, width=LANES):
    """lmt_rate_recovery's walk: rows from the last up, each from its last column down, `width` columns a
    cycle."""
    side, row_len, row_start = tri[:3]
    groups = []
    for r in range(side - 1, -1, -1):
        c = row_len[r]
        while c > 0:
            low = max(0, c - width)
            groups += split_first_copies(list(range(row_start[r] + c - 1, row_start[r] + low - 1, -1)),
                                         e_size, n_size)
            c = low
    return groups


def walk_wide(e_size, n_size, tri, arrive, last):
    """lmt_rate_recovery with GATHER_WIDE: today's walk, but from the cycle `last` on and at N >= 512 sixteen
    columns a cycle, port B of each bank serving one lane and port A the lane eight further on. A group is
    cut where the first copies end and the next group starts right below the cut, as in the hardware."""
    side, row_len, row_start = tri[:3]
    first = e_size - n_size
    issues, cycle = [], 0
    for r in range(side - 1, -1, -1):
        c = int(row_len[r])
        while c > 0:
            top = int(row_start[r]) + c - 1
            cycle = max(cycle, int(arrive[top]))
            count = min(c, WIDE_LANES if n_size >= WIDE_N_MIN and cycle >= last else LANES)
            if e_size >= n_size and top >= first and top - first < count:
                count = top - first + 1
            issues.append((cycle, list(range(top, top - count, -1))))
            cycle += 1
            c -= count
    return issues


def wide_group_rows(e_size, n_size, tri):
    """The most channel memory rows that one sixteen-lane group can write: a group may start at any t, since
    the wide gather can start anywhere in a row, and it holds the next fifteen t below it in its row and on its
    side of the first-copy boundary."""
    row = tri[3]
    ch_row = channel_rows(e_size, n_size)
    first_side = np.arange(e_size) >= e_size - n_size
    top = np.arange(e_size)[:, None]
    ts = top - np.arange(WIDE_LANES)[None, :]
    inside = ts >= 0
    ts = np.where(inside, ts, 0)
    inside &= (row[ts] == row[top]) & (first_side[ts] == first_side[top])
    rows = np.where(inside, ch_row[ts], -1)
    rows.sort(axis=1)
    distinct = (rows[:, 1:] != rows[:, :-1]) & (rows[:, 1:] >= 0)
    return int((distinct.sum(axis=1) + (rows[:, 0] >= 0)).max())


def walk_strips(e_size, n_size, tri):
    """Eight-column strips in load order, rows from the last up in each. It breaks descending t."""
    side, row_len, row_start = tri[:3]
    groups = []
    for s in range(0, side, LANES):
        for r in range(side - 1, -1, -1):
            ts = [row_start[r] + c for c in range(s, min(s + LANES, row_len[r]))]
            groups += split_first_copies(ts, e_size, n_size)
    return groups


def in_order(groups, arrive):
    """Issue cycles of a fixed walk: one group a cycle, each once all of its LLRs are loaded."""
    issues, cycle = [], 0
    for group in groups:
        cycle = max(cycle, int(arrive[group].max()))
        issues.append((cycle, group))
        cycle += 1
    return issues


def order_violations(groups, e_size, n_size):
    """Copies combined before their copy at t + N."""
    rank = np.empty(e_size, dtype=np.int64)
    for index, group in enumerate(groups):
        rank[group] = index
    t = np.arange(e_size - n_size)
    return int((rank[t + n_size] >= rank[t]).sum()) if e_size > n_size else 0


def bank_parts(ts, bank):
    """The fewest reads with distinct banks: the k-th LLR of each bank goes into read k."""
    parts, seen = [], {}
    for t in ts:
        k = seen.get(bank[t], 0)
        seen[bank[t]] = k + 1
        if k == len(parts):
            parts.append([])
        parts[k].append(t)
    return parts


def block_chain(e_size, n_size, tri, arrive, cost):
    """Eight-aligned t blocks (the same eight positions in every round), each issued once loaded and once
    its block at t + N is issued, oldest load first. A block takes one cycle per read that it needs:
    cost "rows" gives a cycle to each triangle row and each side of the first-copy boundary, "banks" a
    cycle to each read with distinct banks on each side of the boundary, and "banks_lane" the same
    without the boundary, for a write port with a write-or-add choice per lane."""
    row, bank = tri[3], bank_of(tri)
    blocks = (e_size + LANES - 1) // LANES
    step = n_size // LANES
    parts, ready_at = [], np.zeros(blocks, dtype=np.int64)
    for b in range(blocks):
        ts = list(range(LANES * b, min(e_size, LANES * b + LANES)))
        ready_at[b] = arrive[ts].max()
        sides = [ts] if cost == "banks_lane" else split_first_copies(ts, e_size, n_size)
        if cost == "rows":
            parts.append([[t for t in side if row[t] == r] for side in sides for r in sorted(set(row[side]))])
        else:
            parts.append([part for side in sides for part in bank_parts(side, bank)])
    order = np.argsort(ready_at, kind="stable")
    issued = np.zeros(blocks, dtype=bool)
    ready, blocked, issues = [], set(), []
    index, cycle, count = 0, 0, 0
    while count < blocks:
        while index < blocks and ready_at[order[index]] <= cycle:
            b = int(order[index])
            index += 1
            if b + step >= blocks or issued[b + step]:
                heapq.heappush(ready, (ready_at[b], b))
            else:
                blocked.add(b)
        if not ready:
            cycle += 1
            continue
        _, b = heapq.heappop(ready)
        for part in parts[b]:
            issues.append((cycle, part))
            cycle += 1
        issued[b] = True
        count += 1
        if b - step in blocked:
            blocked.discard(b - step)
            heapq.heappush(ready, (ready_at[b - step], b - step))
    return issues


def element_schedule(e_size, n_size, tri, arrive, lane_flag):
    """Any loaded LLRs whose copy at t + N is already read, one per bank, in at most two channel memory
    rows and, without lane_flag, all of one kind (first copies written, or others added). Each cycle
    takes the row pair and kind whose best LLR per bank covers the most banks, preferring LLRs with
    more copies still below them."""
    bank, ch_row = bank_of(tri), channel_rows(e_size, n_size)
    kind_of = (np.arange(e_size) >= e_size - n_size).astype(int)
    kinds = [0] if lane_flag else [0, 1]
    rows = int(ch_row.max()) + 1
    heaps = {(k, r, b): [] for k in (0, 1) for r in range(rows) for b in range(BANKS)}
    order = np.argsort(arrive, kind="stable")
    done = np.zeros(e_size, dtype=bool)
    blocked, issues = set(), []
    index, cycle, count = 0, 0, 0

    def push(t):
        kind = 0 if lane_flag else int(kind_of[t])
        heapq.heappush(heaps[(kind, int(ch_row[t]), int(bank[t]))], (-(t // n_size), int(arrive[t]), t))

    while count < e_size:
        while index < e_size and arrive[order[index]] <= cycle:
            t = int(order[index])
            index += 1
            if t + n_size >= e_size or done[t + n_size]:
                push(t)
            else:
                blocked.add(t)
        best, pick = None, []
        for kind in kinds:
            live = [r for r in range(rows) if any(heaps[(kind, r, b)] for b in range(BANKS))]
            for pair in itertools.combinations(live, min(2, len(live))):
                chosen = []
                for b in range(BANKS):
                    tops = [heaps[(kind, r, b)][0] + (r,) for r in pair if heaps[(kind, r, b)]]
                    if tops:
                        chosen.append((kind, min(tops)[3], b, min(tops)))
                score = (len(chosen), -sum(entry[3][0] for entry in chosen))
                if best is None or score > best:
                    best, pick = score, chosen
        group = [heapq.heappop(heaps[(kind, r, b)])[2] for kind, r, b, _ in pick]
        if group:
            issues.append((cycle, group))
        cycle += 1
        done[group] = True
        count += len(group)
        for t in group:
            if t - n_size in blocked:
                blocked.discard(t - n_size)
                push(t - n_size)
    return issues


def check(issues, e_size, n_size, tri, arrive, lanes=LANES, banks=None, ch_rows=2, one_kind=True, order=True,
          two_ports_from=None):
    """Holds a schedule to the buffer, the channel memory write and the combining order, and returns the
    shortest gap in cycles between two copies of one position. From cycle two_ports_from on, a bank gives two
    LLRs a cycle."""
    banks = bank_of(tri) if banks is None else banks
    ch_row = channel_rows(e_size, n_size)
    when = np.full(e_size, -1)
    last_cycle = -1
    for cycle, group in issues:
        assert cycle > last_cycle, f"two reads in cycle {cycle}"
        last_cycle = cycle
        assert len(group) <= lanes, f"cycle {cycle}: {len(group)} lanes"
        ports = 2 if two_ports_from is not None and cycle >= two_ports_from else 1
        assert np.bincount(banks[group]).max() <= ports, f"cycle {cycle}: too many reads of one bank"
        if ch_rows is not None:
            assert len(set(ch_row[group])) <= ch_rows, f"cycle {cycle}: more than {ch_rows} channel rows"
        if one_kind:
            assert len(set(np.array(group) >= e_size - n_size)) == 1, f"cycle {cycle}: writes and adds"
        assert (arrive[group] <= cycle).all(), f"cycle {cycle}: read before loaded"
        assert (when[group] < 0).all(), f"cycle {cycle}: read twice"
        when[group] = cycle
    assert (when >= 0).all(), "LLRs never read"
    if e_size <= n_size:
        return None
    gap = when[:-n_size] - when[n_size:]
    if order:
        assert (gap > 0).all(), "copies out of descending t"
    return int(gap.min())


def tail(issues, last):
    return issues[-1][0] + 1 - last


def bank_bound(e_size, n_size, tri, arrive, last):
    """No schedule ends earlier: a t is read after it is loaded and one cycle after its copy at t + N, and
    each bank gives one LLR a cycle."""
    bank = bank_of(tri)
    earliest = arrive.copy()
    for t in range(e_size - 1 - n_size, -1, -1):
        earliest[t] = max(earliest[t], earliest[t + n_size] + 1)
    bound = 0
    for b in range(BANKS):
        starts = np.sort(earliest[bank == b])
        bound = max(bound, int((starts + len(starts) - np.arange(len(starts))).max()))
    return bound - last


def sub_bank_words(e_size):
    """Words of the fullest bank today, and of the fullest half-bank when column group c div 8 picks one of
    two macros by its parity (sixteen read ports, so a row gathers sixteen columns a cycle)."""
    side, row_len = triangle(e_size)[:2]
    words = [(int((row_len > c).sum()) + LANES - 1) // LANES for c in range(side)]
    return sum(words), max(sum(w for c, w in enumerate(words) if (c // LANES) % 2 == h) for h in (0, 1))


def legal_lengths():
    """E -> the N that code construction gives for some legal uplink K (A and CRC checks, no segmentation)."""
    lengths = {}
    for e_size in range(18, E_MAX + 1):
        found = set()
        for crc, a_range in ((6, range(12, 20)), (11, range(20, 1013))):
            for a_size in a_range:
                k_size = a_size + crc
                if k_size > e_size or (a_size >= 360 and e_size >= 1088):
                    continue
                found.add(1 << construct.mother_length_log(k_size, e_size, 10))
        lengths[e_size] = sorted(found)
    return lengths


def tails(e_size, n_size, load_kind):
    """Every column of the --tails table for one (E, N), each schedule checked."""
    tri = triangle(e_size)
    arrive, last = arrivals(e_size, tri, load_kind)
    col = tri[4]
    columns = {}

    groups = walk_today(e_size, n_size, tri)
    check(in_order(groups, arrive), e_size, n_size, tri, arrive)
    columns["today"] = tail(in_order(groups, arrive), last)

    # sixteen lanes from two macros per bank, picked by the parity of c div 8
    groups = walk_today(e_size, n_size, tri, 2 * LANES)
    check(in_order(groups, arrive), e_size, n_size, tri, arrive, lanes=2 * LANES,
          banks=bank_of(tri) + BANKS * ((col // LANES) % 2), ch_rows=2 if n_size >= 512 else None)
    columns["today_16"] = tail(in_order(groups, arrive), last)

    # port A as well once the whole job is loaded, at N >= 512
    issues = walk_wide(e_size, n_size, tri, arrive, last)
    check(issues, e_size, n_size, tri, arrive, lanes=WIDE_LANES, two_ports_from=last)
    columns["wide"] = tail(issues, last)

    groups = walk_strips(e_size, n_size, tri)
    check(in_order(groups, arrive), e_size, n_size, tri, arrive, order=False)
    columns["strips"] = tail(in_order(groups, arrive), last)

    for cost in ("rows", "banks", "banks_lane"):
        issues = block_chain(e_size, n_size, tri, arrive, cost)
        check(issues, e_size, n_size, tri, arrive, one_kind=cost != "banks_lane")
        columns[f"chain_{cost}"] = tail(issues, last)

    for lane_flag in (False, True):
        issues = element_schedule(e_size, n_size, tri, arrive, lane_flag)
        check(issues, e_size, n_size, tri, arrive, one_kind=not lane_flag)
        columns["any" + ("_lane" if lane_flag else "")] = tail(issues, last)

    columns["bank_bound"] = bank_bound(e_size, n_size, tri, arrive, last)
    return columns


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--check", action="store_true", help="check today's walks and the wide groups at every legal (E, N)")
    parser.add_argument("--tails", action="store_true", help="tails of every walk and schedule over E")
    parser.add_argument("--load", choices=("unit", "fetch"), default="unit",
                        help="eight LLRs a cycle (unit testbench) or the pace of the uplink fetch")
    args = parser.parse_args()

    if args.check:
        lengths = legal_lengths()
        worst_side_ratio = 0
        checked = 0
        strip_bad = 0
        wide_checked = 0
        wide_rows = 0
        for e_size, ns in lengths.items():
            tri = triangle(e_size)
            side = tri[0]
            for n_size in ns:
                if e_size <= n_size:
                    continue
                assert side <= n_size, f"E {e_size} N {n_size}: a row of {side} holds two copies of a position"
                if side > 32:
                    assert n_size >= 256, (e_size, n_size)
                worst_side_ratio = max(worst_side_ratio, side / n_size)
                assert order_violations(walk_today(e_size, n_size, tri), e_size, n_size) == 0
                assert order_violations(walk_today(e_size, n_size, tri, 2 * LANES), e_size, n_size) == 0
                strip_bad += order_violations(walk_strips(e_size, n_size, tri), e_size, n_size) > 0
                if n_size >= WIDE_N_MIN:
                    rows = wide_group_rows(e_size, n_size, tri)
                    assert rows <= 2, f"E {e_size} N {n_size}: a sixteen-lane group writes {rows} channel rows"
                    wide_rows = max(wide_rows, rows)
                    wide_checked += 1
                checked += 1
        words = [sub_bank_words(e_size) for e_size in range(18, E_MAX + 1)]
        print(f"fullest bank {max(w[0] for w in words)} words, fullest half-bank {max(w[1] for w in words)} words")
        print(f"{checked} repetition (E, N) pairs with ilv = 1: T <= N in all (largest T / N {worst_side_ratio:.3f}), "
              f"N >= 256 whenever T > 32, today's walk keeps descending t in all, the strip walk breaks it in "
              f"{strip_bad}")
        print(f"{wide_checked} of them with N >= {WIDE_N_MIN}: every sixteen-lane group, from any t of a row and cut "
              f"at the first copies, writes at most {wide_rows} channel memory rows")

    if args.tails:
        names = None
        for e_size, n_size in [(1060, 1024), (1600, 1024), (2048, 1024), (3000, 1024), (4096, 1024),
                               (5000, 1024), (6000, 1024), (7000, 1024), (7801, 1024), (8192, 1024),
                               (8192, 512), (8192, 256)]:
            columns = tails(e_size, n_size, args.load)
            if names is None:
                names = list(columns)
                print("E     N     " + "  ".join(names))
            print(f"{e_size:<5} {n_size:<5} " + "  ".join(f"{columns[name]:>{len(name)}}" for name in names))


if __name__ == "__main__":
    main()
