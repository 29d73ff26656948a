"""RAM wrapper testbench: one random sequence through the array and macro paths of every shape, against a model."""

import collections
import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

# (depth, width, MACRO_ALWAYS), kept in step with the shape functions of lmt_ram_pair_tb.sv
SHAPES_1P = [(512, 34, 0), (1024, 34, 0), (48, 128, 0), (64, 128, 0), (512, 128, 0), (1152, 6, 0), (1024, 6, 0),
             (16, 512, 0), (24, 128, 0), (24, 128, 1), (16, 128, 1), (48, 128, 1), (16, 128, 0)]
SHAPES_2P = [(1024, 6, 0), (1152, 6, 0), (1024, 17, 0), (2048, 17, 0), (512, 34, 0), (1024, 16, 0), (512, 128, 0),
             (64, 128, 0), (128, 32, 0), (128, 32, 1)]
ADDR_MAX = 11
WIDTH_MAX = 512
RANDOM_CYCLES = 6000
# port A read coverage is kept per block of 512 entries, which never spans two macro rows
BLOCK = 512


def pack(values, size):
    return sum(value << (size * index) for index, value in enumerate(values))


def unpack(word, size, count):
    mask = (1 << size) - 1
    return [(word >> (size * index)) & mask for index in range(count)]


class Shape:
    """Reference contents and the expected read data of one wrapper pair."""

    def __init__(self, rng, depth, width, always):
        self.rng = rng
        self.depth = depth
        self.width = width
        self.always = always
        self.full = (1 << width) - 1
        self.mem = [0] * depth
        self.expected = None
        self.expected_a = None
        self.last_a = None
        self.counts = collections.Counter()
        # word boundaries every 64 entries, where macro rows can meet
        edges = {0, depth - 1}
        for base in range(64, depth, 64):
            edges |= {base - 1, base}
        self.pool = sorted(edges) if len(edges) <= 40 else sorted(rng.sample(sorted(edges), 40))

    def address(self):
        if self.rng.random() < 0.6:
            return self.rng.choice(self.pool)
        return self.rng.randrange(self.depth)

    def junk(self):
        return self.rng.getrandbits(self.width)


def drive(dut, ops):
    """ops: per shape (req, we, addr, wmask, wdata, rd_en, rd_addr, rd_a_en, rd_a_addr)."""
    fields = list(zip(*ops))
    dut.req.value = pack(fields[0], 1)
    dut.we.value = pack(fields[1], 1)
    dut.addr.value = pack(fields[2], ADDR_MAX)
    dut.wmask.value = pack(fields[3], WIDTH_MAX)
    dut.wdata.value = pack(fields[4], WIDTH_MAX)
    dut.rd_en.value = pack(fields[5], 1)
    dut.rd_addr.value = pack(fields[6], ADDR_MAX)
    dut.rd_a_en.value = pack(fields[7], 1)
    dut.rd_a_addr.value = pack(fields[8], ADDR_MAX)


def shape_name(shape):
    return f"{shape.depth} x {shape.width}" + (" (MACRO_ALWAYS)" if shape.always else "")


def check(dut, shapes, cycle):
    count = len(shapes)
    ports = [("port B", "expected", dut.array_rdata, dut.macro_rdata),
             ("port A", "expected_a", dut.array_rdata_a, dut.macro_rdata_a)]
    for port, field, array_signal, macro_signal in ports:
        arrays = unpack(int(array_signal.value), WIDTH_MAX, count)
        macros = unpack(int(macro_signal.value), WIDTH_MAX, count)
        for index, shape in enumerate(shapes):
            expected = getattr(shape, field)
            if expected is None:
                continue
            assert arrays[index] == expected, (
                f"cycle {cycle}, {shape_name(shape)}: {port} of the array path read {arrays[index]:#x}, "
                f"model {expected:#x}")
            assert macros[index] == expected, (
                f"cycle {cycle}, {shape_name(shape)}: {port} of the macro path read {macros[index]:#x}, "
                f"model {expected:#x}")


def idle_a(shape):
    """Port A read inputs of a wrapper without A_READ: junk, which must leave rd_a_data at zero."""
    return (shape.rng.randrange(2), shape.rng.randrange(shape.depth))


def op_1p(shape):
    """One cycle of single-port traffic: write, read or idle with junk on the inputs."""
    rng = shape.rng
    roll = rng.random()
    addr = shape.address()
    if roll < 0.35:
        mask = shape.full if rng.random() < 0.3 else shape.junk()
        data = shape.junk()
        shape.mem[addr] = (shape.mem[addr] & ~mask) | (data & mask)
        return (1, 1, addr, mask, data, 0, 0, *idle_a(shape)), None, None
    if roll < 0.75:
        read = shape.mem[addr]
        return (1, 0, addr, shape.junk(), shape.junk(), 0, 0, *idle_a(shape)), read, None
    return (0, rng.randrange(2), rng.randrange(shape.depth), shape.junk(), shape.junk(), 0, 0,
            *idle_a(shape)), None, None


def op_2p(shape):
    """One cycle of two-port traffic, never reading the address written in the same cycle."""
    rng = shape.rng
    write = rng.random() < 0.5
    read = rng.random() < 0.5
    wr_addr = shape.address()
    rd_addr = shape.address()
    if write and read and rd_addr == wr_addr:
        rd_addr = (wr_addr + 1) % shape.depth
    data = shape.junk()
    old = shape.mem[rd_addr]
    if write:
        shape.mem[wr_addr] = data
    op = (int(write), rng.randrange(2), wr_addr, shape.junk(), data, int(read), rd_addr, *idle_a(shape))
    return op, (old if read else None), None


def op_2p_read_a(shape):
    """One cycle of two-port traffic with port A reads in the cycles without a write.

    Some writes go to the address of the last port A read while rd_a_data holds it,
    and some port A reads take the address port B reads in the same cycle.
    """
    rng = shape.rng
    counts = shape.counts
    write = rng.random() < 0.4
    read = rng.random() < 0.5
    read_a = not write and rng.random() < 0.7
    wr_addr = shape.address()
    rd_addr = shape.address()
    rd_a_addr = shape.address()
    if write and shape.last_a is not None and rng.random() < 0.2:
        wr_addr = shape.last_a
    if write and read and rd_addr == wr_addr:
        rd_addr = (wr_addr + 1) % shape.depth
    if read_a and read and rng.random() < 0.2:
        rd_a_addr = rd_addr
    data = shape.junk()
    old = shape.mem[rd_addr]
    old_a = shape.mem[rd_a_addr]

    # coverage
    if write and wr_addr == shape.last_a:
        counts["write to the held address"] += 1
    if read_a:
        counts[f"block {rd_a_addr // BLOCK}"] += 1
        if shape.last_a is not None and rd_a_addr // BLOCK != shape.last_a // BLOCK:
            counts["block change"] += 1
        if read and rd_a_addr == rd_addr:
            counts["same address on A and B"] += 1
        elif read and rd_a_addr // BLOCK != rd_addr // BLOCK:
            counts["other blocks on A and B"] += 1
    if write:
        shape.mem[wr_addr] = data
    if read_a:
        shape.last_a = rd_a_addr

    op = (int(write), rng.randrange(2), wr_addr, shape.junk(), data, int(read), rd_addr, int(read_a),
          rd_a_addr if read_a else rng.randrange(shape.depth))
    return op, (old if read else None), (old_a if read_a else None)


def read_a_coverage(shape):
    """Events the port A traffic of one shape must have produced."""
    blocks = (shape.depth + BLOCK - 1) // BLOCK
    events = [f"block {block}" for block in range(blocks)]
    events += ["write to the held address", "same address on A and B"]
    if blocks > 1:
        events += ["block change", "other blocks on A and B"]
    return events


@cocotb.test()
async def random_traffic(dut):
    two_port = os.environ.get("TWO_PORT", "0") == "1"
    read_a = os.environ.get("A_READ", "0") == "1"
    seed = int(os.environ.get("RAM_SEED", "1"))
    rng = random.Random(seed)
    shapes = [Shape(random.Random(rng.getrandbits(32)), depth, width, always)
              for depth, width, always in (SHAPES_2P if two_port else SHAPES_1P)]
    if read_a:
        op = op_2p_read_a
    else:
        op = op_2p if two_port else op_1p
        for shape in shapes:
            shape.expected_a = 0
    cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())

    # fill every word so that every bit read later is known
    fill = max(shape.depth for shape in shapes)
    for cycle in range(fill):
        await FallingEdge(dut.clk)
        ops = []
        for shape in shapes:
            a_inputs = (0, 0) if read_a else idle_a(shape)
            if cycle < shape.depth:
                data = shape.junk()
                shape.mem[cycle] = data
                if two_port:
                    ops.append((1, 0, cycle, 0, data, 0, 0, *a_inputs))
                else:
                    ops.append((1, 1, cycle, shape.full, data, 0, 0, *a_inputs))
            else:
                ops.append((0, 0, 0, 0, 0, 0, 0, *a_inputs))
        drive(dut, ops)
        if not read_a:
            check(dut, shapes, -fill + cycle)

    pending = [None] * len(shapes)
    pending_a = [None] * len(shapes)
    reads = [0] * len(shapes)
    reads_a = [0] * len(shapes)
    for cycle in range(RANDOM_CYCLES):
        await FallingEdge(dut.clk)
        for index, shape in enumerate(shapes):
            if pending[index] is not None:
                shape.expected = pending[index]
                reads[index] += 1
            if pending_a[index] is not None:
                shape.expected_a = pending_a[index]
                reads_a[index] += 1
        check(dut, shapes, cycle)
        ops = []
        for index, shape in enumerate(shapes):
            this_op, pending[index], pending_a[index] = op(shape)
            ops.append(this_op)
        drive(dut, ops)

    await FallingEdge(dut.clk)
    for index, shape in enumerate(shapes):
        if pending[index] is not None:
            shape.expected = pending[index]
        if pending_a[index] is not None:
            shape.expected_a = pending_a[index]
    check(dut, shapes, RANDOM_CYCLES)
    dut._log.info("reads per shape: %s", reads)
    if read_a:
        dut._log.info("port A reads per shape: %s", reads_a)
        for shape in shapes:
            dut._log.info("%s: %s", shape_name(shape), dict(shape.counts))
            missing = [event for event in read_a_coverage(shape) if shape.counts[event] == 0]
            assert not missing, f"{shape_name(shape)}: port A traffic never had {missing}"
