"""Downlink column table testbench: lmt_crc_cols against the model's columns, payload order and initial syndrome."""

import random
import sys
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[2]
sys.path.insert(0, str(ROOT / "dv" / "model"))
sys.path.insert(0, str(ROOT / "dv" / "tb"))

from lmt_model import construct  # noqa: E402
from watchdog import Watchdog  # noqa: E402

CLOCK_PS = 10_000
WATCHDOG_CYCLES = 200_000
LANES = 8
COL_W = 30
PAY_W = 8
K_MIN, K_MAX = 36, 164
USER_MAX = 7
# E only picks the mother code, which the tables do not depend on
E_SIZE = 432


class Table:
    """What the model expects in the tables for one K, rank by rank."""

    def __init__(self, k_size):
        code = construct.build("dl", k_size, E_SIZE, 24)
        self.k_size = k_size
        self.init = int(code.init_syndrome)
        self.payload = [int(index) for index in code.crc_order]
        self.columns = []
        for rank in range(k_size):
            final = int(code.final_mask[rank])
            assert final & (final - 1) == 0, f"K={k_size}: two syndrome bits final at rank {rank}"
            check, bit = (1, final.bit_length() - 1) if final else (0, 0)
            self.columns.append((int(code.columns[rank]), check, bit))


TABLES = {}


def table(k_size):
    if k_size not in TABLES:
        TABLES[k_size] = Table(k_size)
    return TABLES[k_size]


def lanes(word, size):
    return [(word >> (lane * size)) & ((1 << size) - 1) for lane in range(LANES)]


def column_fields(entry):
    """Column, check flag and syndrome bit of a lane; the bit counts only with the flag."""
    column, check = entry >> 6, (entry >> 5) & 1
    return column, check, entry & 31 if check else 0


class Bench:
    """Drives lmt_crc_cols: requests, releases, and both read ports every cycle."""

    def __init__(self, dut, seed):
        self.dut = dut
        self.random = random.Random(seed)
        self.cycle = 0

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, CLOCK_PS, unit="ps").start())
        self.watchdog = Watchdog(CLOCK_PS, WATCHDOG_CYCLES)
        for name in ("ctor_cols_req_valid", "ctor_cols_k", "crc_cols_rd_en", "crc_cols_rd_addr",
                     "rw_cols_pay_rd_en", "rw_cols_pay_addr", "rw_cols_release"):
            getattr(dut, name).value = 0
        dut.rst_n.value = 0
        await ClockCycles(dut.clk, 3)
        dut.rst_n.value = 1
        await RisingEdge(dut.clk)
        cocotb.start_soon(self.count())

    async def count(self):
        while True:
            await RisingEdge(self.dut.clk)
            self.cycle += 1

    def users(self):
        return int(self.dut.u_ctrl.users_q.value)

    async def request(self, k_size, release=False, limit=2_000):
        """Holds a request until it is granted; returns the cycles it waited and the initial syndrome.

        With release set, the same cycles carry a release, so grant and release
        meet in the grant cycle.
        """
        dut = self.dut
        await RisingEdge(dut.clk)
        dut.ctor_cols_req_valid.value = 1
        dut.ctor_cols_k.value = k_size
        if release:
            dut.rw_cols_release.value = 1
        waited = 0
        while True:
            await ReadOnly()
            if int(dut.cols_ctor_req_ready.value):
                init = int(dut.cols_ctor_init.value)
                break
            waited += 1
            assert waited < limit, f"K={k_size}: no grant after {limit} cycles"
            await RisingEdge(dut.clk)
        await RisingEdge(dut.clk)
        dut.ctor_cols_req_valid.value = 0
        if release:
            dut.rw_cols_release.value = 0
        return waited, init

    async def release(self):
        dut = self.dut
        await RisingEdge(dut.clk)
        dut.rw_cols_release.value = 1
        await RisingEdge(dut.clk)
        dut.rw_cols_release.value = 0

    async def read(self, enable, addr, data, addresses, size):
        """One read per address, pipelined; returns the lanes of each read."""
        dut = self.dut
        words = []
        for index in range(len(addresses) + 1):
            await RisingEdge(dut.clk)
            enable.value = int(index < len(addresses))
            if index < len(addresses):
                addr.value = addresses[index]
            await ReadOnly()
            if index > 0:
                words.append(lanes(int(data.value), size))
        await RisingEdge(dut.clk)
        enable.value = 0
        return words

    def addresses(self, k_size):
        """Every rank from a random first lane, then a few reads at random ranks."""
        start = self.random.randrange(LANES)
        addresses = ([0] if start else []) + list(range(start, k_size, LANES))
        return addresses + [self.random.randrange(k_size) for _ in range(4)]

    async def check(self, k_size, tag=""):
        """Reads both tables and compares every rank below K with the model."""
        dut = self.dut
        expect = table(k_size)
        tag = f"K={k_size}{tag}"
        addresses = self.addresses(k_size)
        reads = await self.read(dut.crc_cols_rd_en, dut.crc_cols_rd_addr, dut.cols_crc_col, addresses, COL_W)
        seen = set()
        for address, word in zip(addresses, reads):
            for lane, entry in enumerate(word):
                rank = address + lane
                if rank < k_size:
                    seen.add(rank)
                    got = column_fields(entry)
                    assert got == expect.columns[rank], \
                        f"{tag}: rank {rank} column {got[0]:06x} check {got[1:]} != " \
                        f"{expect.columns[rank][0]:06x} {expect.columns[rank][1:]}"
        assert seen == set(range(k_size)), f"{tag}: columns of {k_size - len(seen)} ranks not read"

        addresses = self.addresses(k_size)
        reads = await self.read(dut.rw_cols_pay_rd_en, dut.rw_cols_pay_addr, dut.cols_rw_pay, addresses, PAY_W)
        seen = set()
        for address, word in zip(addresses, reads):
            for lane, index in enumerate(word):
                rank = address + lane
                if rank < k_size:
                    seen.add(rank)
                    assert index == expect.payload[rank], \
                        f"{tag}: rank {rank} payload index {index} != {expect.payload[rank]}"
        assert seen == set(range(k_size)), f"{tag}: payload indices of {k_size - len(seen)} ranks not read"

    async def watch(self, k_size, stop, tag):
        """Reads both ports at random ranks every cycle until stop is set and checks each read."""
        dut = self.dut
        expect = table(k_size)
        pending = None
        reads = 0
        while True:
            await RisingEdge(dut.clk)
            if stop["now"]:
                dut.crc_cols_rd_en.value = 0
                dut.rw_cols_pay_rd_en.value = 0
            else:
                col_rank, pay_rank = self.random.randrange(k_size), self.random.randrange(k_size)
                dut.crc_cols_rd_en.value = 1
                dut.crc_cols_rd_addr.value = col_rank
                dut.rw_cols_pay_rd_en.value = 1
                dut.rw_cols_pay_addr.value = pay_rank
            await ReadOnly()
            if pending is not None:
                col_rank_q, pay_rank_q = pending
                columns = lanes(int(dut.cols_crc_col.value), COL_W)
                payload = lanes(int(dut.cols_rw_pay.value), PAY_W)
                for lane in range(LANES):
                    if col_rank_q + lane < k_size:
                        assert column_fields(columns[lane]) == expect.columns[col_rank_q + lane], \
                            f"K={k_size} {tag}: column of rank {col_rank_q + lane} changed"
                    if pay_rank_q + lane < k_size:
                        assert payload[lane] == expect.payload[pay_rank_q + lane], \
                            f"K={k_size} {tag}: payload index of rank {pay_rank_q + lane} changed"
                reads += 1
            if stop["now"]:
                stop["reads"] = reads
                return
            pending = (col_rank, pay_rank)


@cocotb.test()
async def every_k(dut):
    """Every downlink K once: columns, check bits, payload indices and initial syndrome against the model."""
    bench = Bench(dut, 1)
    await bench.start()
    build_cycles = set()
    for k_size in range(K_MIN, K_MAX + 1):
        waited, init = await bench.request(k_size)
        assert init == table(k_size).init, f"K={k_size}: initial syndrome {init:06x} != {table(k_size).init:06x}"
        build_cycles.add(waited)
        await bench.check(k_size)
        await bench.release()
        await ReadOnly()
        assert bench.users() == 0
    dut._log.info("request to grant with a rebuild: %s cycles", sorted(build_cycles))
    assert len(build_cycles) == 1, f"rebuild time depends on K: {sorted(build_cycles)}"


@cocotb.test()
async def same_k_at_once(dut):
    """Requests of the table's K are granted in their request cycle, whatever the number of users."""
    bench = Bench(dut, 2)
    await bench.start()
    k_size = 100
    waited, init = await bench.request(k_size)
    assert waited > 0, "an empty table granted without a build"
    for users in range(2, USER_MAX + 1):
        waited, again = await bench.request(k_size)
        assert waited == 0, f"same-K request with {users - 1} users waited {waited} cycles"
        assert again == init, "initial syndrome changed between grants of one K"
        await ReadOnly()
        assert bench.users() == users

    # at the user limit a request waits for a release, then it is granted
    task = cocotb.start_soon(bench.request(k_size))
    await ClockCycles(dut.clk, 10)
    assert not task.done(), "request granted beyond the user limit"
    await bench.release()
    waited, _ = await task
    assert 0 < waited <= 15, f"request at the limit waited {waited} cycles"
    await ReadOnly()
    assert bench.users() == USER_MAX
    await bench.check(k_size)
    for _ in range(USER_MAX):
        await bench.release()


@cocotb.test()
async def k_change_waits_for_users(dut):
    """A new K waits for the last release, the old table stays readable until then, then it is rebuilt."""
    bench = Bench(dut, 3)
    await bench.start()
    old, new = 164, 57
    await bench.request(old)
    await bench.request(old)
    await bench.request(old)
    await ReadOnly()
    assert bench.users() == 3

    # readers of the old table every cycle while the new request waits
    stop = {"now": False}
    watcher = cocotb.start_soon(bench.watch(old, stop, "while a new K waits"))
    waiting = cocotb.start_soon(bench.request(new))
    for held in (3, 2, 1):
        await ClockCycles(dut.clk, bench.random.randrange(5, 40))
        assert not waiting.done(), f"new K granted with {held} users of the old table"
        if held == 1:
            # reads stop before the last release, as a result writer's do
            stop["now"] = True
            await watcher
        await bench.release()
        released = bench.cycle
    assert stop["reads"] > 30, f"only {stop['reads']} reads of the old table"
    waited, init = await waiting
    rebuild = bench.cycle - released
    dut._log.info("K %d to %d: granted %d cycles after the last release", old, new, rebuild)
    assert init == table(new).init
    await bench.check(new, " after the change")

    # and the request of the first build took the same time from its start
    await bench.release()
    first, _ = await bench.request(old)
    assert abs(rebuild - first) <= 2, f"rebuild after release {rebuild} cycles, from idle {first}"
    await bench.check(old, " after changing back")
    await bench.release()


@cocotb.test()
async def grant_and_release_in_one_cycle(dut):
    """A grant and a release in the same cycle both count, so the number of users stays."""
    bench = Bench(dut, 4)
    await bench.start()
    k_size = 36
    await bench.request(k_size)
    await bench.request(k_size)
    for _ in range(5):
        waited, _ = await bench.request(k_size, release=True)
        assert waited == 0
        await ReadOnly()
        assert bench.users() == 2, f"{bench.users()} users after a grant with a release"

    # back-to-back grants each with a release, then two releases empty the table
    await RisingEdge(dut.clk)
    dut.ctor_cols_req_valid.value = 1
    dut.ctor_cols_k.value = k_size
    dut.rw_cols_release.value = 1
    for _ in range(6):
        await ReadOnly()
        assert int(dut.cols_ctor_req_ready.value) == 1
        await RisingEdge(dut.clk)
    dut.ctor_cols_req_valid.value = 0
    dut.rw_cols_release.value = 0
    await ReadOnly()
    assert bench.users() == 2

    # the K change needs both remaining releases
    waiting = cocotb.start_soon(bench.request(80))
    await bench.release()
    await ClockCycles(dut.clk, 30)
    assert not waiting.done(), "new K granted with one user left"
    await bench.check(k_size, " with one user left")
    await bench.release()
    await waiting
    await bench.check(80)


@cocotb.test()
async def random_traffic(dut):
    """Random requests and releases with runs of one K, checked by readers of the granted K."""
    bench = Bench(dut, 5)
    await bench.start()
    held = 0
    current = None
    for step in range(300):
        choice = bench.random.random()
        if held and (choice < 0.4 or held == USER_MAX):
            await bench.release()
            held -= 1
        else:
            k_size = current if current and bench.random.random() < 0.8 else bench.random.randint(K_MIN, K_MAX)
            if k_size != current and held:
                # a new K waits, so release all users while it is pending
                waiting = cocotb.start_soon(bench.request(k_size))
                for _ in range(held):
                    await ClockCycles(dut.clk, bench.random.randrange(1, 4))
                    assert not waiting.done(), f"step {step}: new K granted while the old is held"
                    await bench.release()
                waited, init = await waiting
                held = 0
            else:
                release = held and bench.random.random() < 0.3
                waited, init = await bench.request(k_size, release=release)
                held -= int(bool(release))
                if k_size == current:
                    assert waited == 0, f"step {step}: same K waited {waited} cycles"
            held += 1
            current = k_size
            assert init == table(k_size).init, f"step {step}: initial syndrome of K={k_size}"
        await ReadOnly()
        assert bench.users() == held, f"step {step}: {bench.users()} users, expected {held}"
        if held and bench.random.random() < 0.15:
            await bench.check(current, f" at step {step}")
    for _ in range(held):
        await bench.release()
