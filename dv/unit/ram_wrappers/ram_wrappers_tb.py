"""RAM wrapper testbench: one random sequence through the array and macro paths of every shape, against a model."""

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
    """ops: per shape (req, we, addr, wmask, wdata, rd_en, rd_addr)."""
    fields = list(zip(*ops))
    dut.req.value = pack(fields[0], 1)
    dut.we.value = pack(fields[1], 1)
    dut.addr.value = pack(fields[2], ADDR_MAX)
    dut.wmask.value = pack(fields[3], WIDTH_MAX)
    dut.wdata.value = pack(fields[4], WIDTH_MAX)
    dut.rd_en.value = pack(fields[5], 1)
    dut.rd_addr.value = pack(fields[6], ADDR_MAX)


def check(dut, shapes, cycle):
    count = len(shapes)
    arrays = unpack(int(dut.array_rdata.value), WIDTH_MAX, count)
    macros = unpack(int(dut.macro_rdata.value), WIDTH_MAX, count)
    for index, shape in enumerate(shapes):
        if shape.expected is None:
            continue
        name = f"{shape.depth} x {shape.width}" + (" (MACRO_ALWAYS)" if shape.always else "")
        assert arrays[index] == shape.expected, (
            f"cycle {cycle}, {name}: array path read {arrays[index]:#x}, model {shape.expected:#x}")
        assert macros[index] == shape.expected, (
            f"cycle {cycle}, {name}: macro path read {macros[index]:#x}, model {shape.expected:#x}")


def op_1p(shape):
    """One cycle of single-port traffic: write, read or idle with junk on the inputs."""
    rng = shape.rng
    roll = rng.random()
    addr = shape.address()
    if roll < 0.35:
        mask = shape.full if rng.random() < 0.3 else shape.junk()
        data = shape.junk()
        shape.mem[addr] = (shape.mem[addr] & ~mask) | (data & mask)
        return (1, 1, addr, mask, data, 0, 0)
    if roll < 0.75:
        read = shape.mem[addr]
        return (1, 0, addr, shape.junk(), shape.junk(), 0, 0), read
    return (0, rng.randrange(2), rng.randrange(shape.depth), shape.junk(), shape.junk(), 0, 0)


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
    op = (int(write), rng.randrange(2), wr_addr, shape.junk(), data, int(read), rd_addr)
    return (op, old) if read else op


@cocotb.test()
async def random_traffic(dut):
    two_port = os.environ.get("TWO_PORT", "0") == "1"
    seed = int(os.environ.get("RAM_SEED", "1"))
    rng = random.Random(seed)
    shapes = [Shape(random.Random(rng.getrandbits(32)), depth, width, always)
              for depth, width, always in (SHAPES_2P if two_port else SHAPES_1P)]
    cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())

    # fill every word so that every bit read later is known
    fill = max(shape.depth for shape in shapes)
    for cycle in range(fill):
        await FallingEdge(dut.clk)
        ops = []
        for shape in shapes:
            if cycle < shape.depth:
                data = shape.junk()
                shape.mem[cycle] = data
                if two_port:
                    ops.append((1, 0, cycle, 0, data, 0, 0))
                else:
                    ops.append((1, 1, cycle, shape.full, data, 0, 0))
            else:
                ops.append((0, 0, 0, 0, 0, 0, 0))
        drive(dut, ops)

    pending = [None] * len(shapes)
    reads = [0] * len(shapes)
    for cycle in range(RANDOM_CYCLES):
        await FallingEdge(dut.clk)
        for index, shape in enumerate(shapes):
            if pending[index] is not None:
                shape.expected = pending[index]
                reads[index] += 1
        check(dut, shapes, cycle)
        ops = []
        for index, shape in enumerate(shapes):
            result = op_2p(shape) if two_port else op_1p(shape)
            if len(result) == 2:
                op, pending[index] = result
            else:
                op, pending[index] = result, None
            ops.append(op)
        drive(dut, ops)

    await FallingEdge(dut.clk)
    for index, shape in enumerate(shapes):
        if pending[index] is not None:
            shape.expected = pending[index]
    check(dut, shapes, RANDOM_CYCLES)
    dut._log.info("reads per shape: %s", reads)
