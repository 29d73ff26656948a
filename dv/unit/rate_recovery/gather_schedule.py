#!/usr/bin/env python3
"""Cycle model of the ilv = 1 row gather of rate recovery, outside every make target.

We load eight LLRs a cycle in column order and count the cycles from the last
beat to the last gather issue, for the row walk of lmt_rate_recovery and for
other walks and schedules. --check runs every walk against the descending-t
combining order of the decoding rules, for every legal E and every N that code
construction gives.
"""

import argparse
import heapq
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[3] / "dv" / "model"))
from lmt_model import construct  # noqa: E402

LANES = 8
E_MAX = 8192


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


def ready_cycle(need):
    """First cycle in which `need` LLRs are loaded, at eight a cycle from cycle 0."""
    return (need + LANES - 1) // LANES - 1


def static_tail(groups, load, e_size):
    cycle = 0
    for group in groups:
        cycle = max(cycle, ready_cycle(load[group].max() + 1)) + 1
    return cycle - ready_cycle(e_size)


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


def walk_strips(e_size, n_size, tri):
    """Eight-column strips in load order, rows from the last up in each. It breaks descending t."""
    side, row_len, row_start = tri[:3]
    groups = []
    for s in range(0, side, LANES):
        for r in range(side - 1, -1, -1):
            ts = [row_start[r] + c for c in range(s, min(s + LANES, row_len[r]))]
            groups += split_first_copies(ts, e_size, n_size)
    return groups


def order_violations(groups, e_size, n_size):
    """Copies combined before their copy at t + N."""
    rank = np.empty(e_size, dtype=np.int64)
    for index, group in enumerate(groups):
        rank[group] = index
    t = np.arange(e_size - n_size)
    return int((rank[t + n_size] >= rank[t]).sum()) if e_size > n_size else 0


def element_ideal(e_size, n_size, tri):
    """List schedule of any eight ready LLRs a cycle, oldest load first."""
    load = tri[5]
    arrive = ready_cycle(load + 1)
    order = np.argsort(arrive, kind="stable")
    done = np.zeros(e_size, dtype=bool)
    ready, blocked = [], set()
    index, cycle, count = 0, 0, 0
    while count < e_size:
        while index < e_size and arrive[order[index]] <= cycle:
            t = int(order[index])
            index += 1
            if t + n_size >= e_size or done[t + n_size]:
                heapq.heappush(ready, (arrive[t], t))
            else:
                blocked.add(t)
        issued = [heapq.heappop(ready)[1] for _ in range(min(LANES, len(ready)))]
        done[issued] = True
        count += len(issued)
        cycle += 1
        for t in issued:
            if t - n_size in blocked:
                blocked.discard(t - n_size)
                heapq.heappush(ready, (arrive[t - n_size], t - n_size))
    return cycle - ready_cycle(e_size)


def block_chain(e_size, n_size, tri, straddle_cost=True):
    """Eight-aligned t blocks (the same eight positions in every round), each issued once loaded and once
    its block at t + N is issued, oldest load first; a block over two triangle rows or over the first-copy
    boundary takes a cycle a part."""
    row, load = tri[3], tri[5]
    blocks = (e_size + LANES - 1) // LANES
    step = n_size // LANES
    arrive = np.zeros(blocks, dtype=np.int64)
    cost = np.ones(blocks, dtype=np.int64)
    for b in range(blocks):
        ts = np.arange(LANES * b, min(e_size, LANES * b + LANES))
        arrive[b] = ready_cycle(load[ts].max() + 1)
        if straddle_cost:
            cost[b] = len(np.unique(row[ts])) + int((ts.min() < e_size - n_size) and (ts.max() >= e_size - n_size))
    order = np.argsort(arrive, kind="stable")
    issued_at = np.full(blocks, -1)
    ready, blocked = [], set()
    index, cycle, count, busy, finish = 0, 0, 0, 0, 0
    while count < blocks:
        while index < blocks and arrive[order[index]] <= cycle:
            b = int(order[index])
            index += 1
            if b + step >= blocks or issued_at[b + step] >= 0:
                heapq.heappush(ready, (arrive[b], b))
            else:
                blocked.add(b)
        if busy:
            busy -= 1
        elif ready:
            _, b = heapq.heappop(ready)
            issued_at[b] = cycle
            count += 1
            busy = cost[b] - 1
            finish = cycle + cost[b]
            if b - step in blocked:
                blocked.discard(b - step)
                heapq.heappush(ready, (arrive[b - step], b - step))
        cycle += 1
    return finish - ready_cycle(e_size)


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


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--check", action="store_true", help="check every legal (E, N)")
    parser.add_argument("--tails", action="store_true", help="tails at N = 1,024 over E")
    args = parser.parse_args()

    if args.check:
        lengths = legal_lengths()
        worst_side_ratio = 0
        checked = 0
        strip_bad = 0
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
                checked += 1
        words = [sub_bank_words(e_size) for e_size in range(18, E_MAX + 1)]
        print(f"fullest bank {max(w[0] for w in words)} words, fullest half-bank {max(w[1] for w in words)} words")
        print(f"{checked} repetition (E, N) pairs with ilv = 1: T <= N in all (largest T / N {worst_side_ratio:.3f}), "
              f"N >= 256 whenever T > 32, today's walk keeps descending t in all, the strip walk breaks it in "
              f"{strip_bad}")

    if args.tails:
        # today_16 gathers sixteen columns a cycle, strips is the walk above
        print("E     N     today  today_16  strips  block_chain  block_chain_free_straddle  element_ideal")
        for e_size, n_size in [(1060, 1024), (1600, 1024), (2048, 1024), (3000, 1024), (4096, 1024),
                               (5000, 1024), (6000, 1024), (7000, 1024), (7801, 1024), (8192, 1024),
                               (8192, 512), (8192, 256)]:
            tri = triangle(e_size)
            print(f"{e_size:<5} {n_size:<5} {static_tail(walk_today(e_size, n_size, tri), tri[5], e_size):>5}  "
                  f"{static_tail(walk_today(e_size, n_size, tri, 2 * LANES), tri[5], e_size):>8}  "
                  f"{static_tail(walk_strips(e_size, n_size, tri), tri[5], e_size):>6}  "
                  f"{block_chain(e_size, n_size, tri):>11}  {block_chain(e_size, n_size, tri, False):>25}  "
                  f"{element_ideal(e_size, n_size, tri):>13}")


if __name__ == "__main__":
    main()
