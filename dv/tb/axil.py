"""AXI4-Lite manager driver and protocol monitor."""

import random

import cocotb
from cocotb.triggers import FallingEdge, First, Lock, ReadOnly, RisingEdge
from cocotb.utils import get_sim_time

OKAY = 0
SLVERR = 2

# write orders
TOGETHER = "together"
ADDRESS_FIRST = "address_first"
DATA_FIRST = "data_first"


class AxilProtocolError(AssertionError):
    pass


def _bit(signal):
    try:
        return int(signal.value) & 1
    except ValueError:
        # only a gate-level netlist has X or Z here
        raise AxilProtocolError(f"{signal._name} is {signal.value} at {get_sim_time('ns')} ns") from None


def _word(signal):
    try:
        return int(signal.value)
    except ValueError:
        raise AxilProtocolError(f"{signal._name} is {signal.value} at {get_sim_time('ns')} ns") from None


class AxilManager:
    """Drives one write and one read at a time, optionally with random valid and ready gaps."""

    def __init__(self, dut, clock, prefix="s_axil", seed=1, gap_percent=0):
        self.clock = clock
        self.port = {name: getattr(dut, f"{prefix}_{name}") for name in (
            "awaddr", "awprot", "awvalid", "awready", "wdata", "wstrb", "wvalid", "wready",
            "bresp", "bvalid", "bready", "araddr", "arprot", "arvalid", "arready",
            "rdata", "rresp", "rvalid", "rready")}
        self.random = random.Random(seed)
        self.gap_percent = gap_percent
        self.write_lock = Lock()
        self.read_lock = Lock()
        self.tasks = set()
        self.idle()

    def _spawn(self, coroutine):
        task = cocotb.start_soon(coroutine)
        self.tasks.add(task)
        return task

    async def _join(self, task):
        try:
            return await task
        finally:
            self.tasks.discard(task)

    def abort(self):
        """Abandons every transfer in flight, as a reset of the interconnect does."""
        for task in list(self.tasks):
            task.cancel()
        self.tasks.clear()
        self.write_lock = Lock()
        self.read_lock = Lock()
        self.idle()

    def idle(self):
        for name in ("awaddr", "awprot", "awvalid", "wdata", "wstrb", "wvalid", "bready",
                     "araddr", "arprot", "arvalid", "rready"):
            self.port[name].value = 0

    def _gap(self):
        if not self.gap_percent:
            return 0
        return self.random.randrange(4) if self.random.randrange(100) < self.gap_percent else 0

    async def _cycles(self, count):
        for _ in range(count):
            await RisingEdge(self.clock)

    async def _handshake(self, valid, ready, fields, delay):
        await self._cycles(delay)
        for name, value in fields.items():
            self.port[name].value = value
        self.port[valid].value = 1
        while True:
            await RisingEdge(self.clock)
            if _bit(self.port[ready]):
                break
        self.port[valid].value = 0

    async def _response(self, valid, ready, fields, ready_delay):
        delay = self._gap() if ready_delay is None else ready_delay
        if delay == 0:
            self.port[ready].value = 1
        while True:
            await RisingEdge(self.clock)
            if _bit(self.port[valid]):
                if delay > 0:
                    delay -= 1
                    if delay == 0:
                        self.port[ready].value = 1
                    continue
                if _bit(self.port[ready]):
                    values = [int(self.port[name].value) for name in fields]
                    self.port[ready].value = 0
                    return values

    async def write(self, address, data, strobe=0xF, order=TOGETHER, delay=None, ready_delay=None):
        """Returns BRESP."""
        async with self.write_lock:
            lead = self._gap() if delay is None else delay
            address_delay = data_delay = lead
            if order == ADDRESS_FIRST:
                data_delay = lead + 1 + (self._gap() if delay is None else delay)
            elif order == DATA_FIRST:
                address_delay = lead + 1 + (self._gap() if delay is None else delay)
            address_task = self._spawn(self._handshake(
                "awvalid", "awready", {"awaddr": address, "awprot": 0}, address_delay))
            data_task = self._spawn(self._handshake(
                "wvalid", "wready", {"wdata": data & 0xFFFFFFFF, "wstrb": strobe}, data_delay))
            response_task = self._spawn(self._response("bvalid", "bready", ["bresp"], ready_delay))
            await self._join(address_task)
            await self._join(data_task)
            (response,) = await self._join(response_task)
            return response

    async def read(self, address, delay=None, ready_delay=None):
        """Returns (RDATA, RRESP)."""
        async with self.read_lock:
            lead = self._gap() if delay is None else delay
            address_task = self._spawn(self._handshake(
                "arvalid", "arready", {"araddr": address, "arprot": 0}, lead))
            response_task = self._spawn(self._response("rvalid", "rready", ["rdata", "rresp"], ready_delay))
            await self._join(address_task)
            data, response = await self._join(response_task)
            return data, response


class AxilMonitor:
    """Checks the subordinate's outputs: responses only after requests, held stable until taken."""

    def __init__(self, dut, clock, reset, prefix="s_axil"):
        self.clock = clock
        self.reset = reset
        self.port = {name: getattr(dut, f"{prefix}_{name}") for name in (
            "awvalid", "awready", "wvalid", "wready", "bresp", "bvalid", "bready",
            "arvalid", "arready", "rdata", "rresp", "rvalid", "rready")}
        self.errors = []
        self.writes = 0
        self.reads = 0
        self.responses = {"b": 0, "r": 0}
        self.reset_edges = 0
        self._task = cocotb.start_soon(self._run())

    def _fail(self, message):
        self.errors.append(message)
        raise AxilProtocolError(message)

    async def _sleep_while_idle(self):
        """Skips the clock while every valid is low, because the simulation is slow per Python call."""
        if self.reset_edges <= 2 or self.held["b"] is not None or self.held["r"] is not None:
            return
        await ReadOnly()
        valids = [self.port[name] for name in ("awvalid", "wvalid", "arvalid", "bvalid", "rvalid")]
        if any(_bit(signal) for signal in valids) or not _bit(self.reset):
            return
        await First(*[RisingEdge(signal) for signal in valids], FallingEdge(self.reset))

    def clear(self):
        self.address_count = self.data_count = self.read_count = 0
        self.b_count = self.r_count = 0
        self.held = {"b": None, "r": None}

    def _check_held(self, channel, valid, ready, fields):
        previous = self.held[channel]
        if not _bit(self.port[valid]):
            if previous is not None:
                self._fail(f"{channel}valid dropped before {channel}ready")
            self.held[channel] = None
            return
        # the payload is read only while valid, because a netlist's may be X otherwise
        value = tuple(_word(self.port[name]) for name in fields)
        if previous is not None and previous != value:
            self._fail(f"{channel} payload changed while {channel}valid waited: {previous} -> {value}")
        self.held[channel] = None if _bit(self.port[ready]) else value

    async def _run(self):
        self.clear()
        while True:
            await self._sleep_while_idle()
            await RisingEdge(self.clock)
            if not _bit(self.reset):
                self.clear()
                self.reset_edges = 0
                for name in ("awready", "wready", "arready", "bvalid", "rvalid"):
                    if _bit(self.port[name]):
                        self._fail(f"{name} high while rst_n is low")
                continue
            self.reset_edges += 1

            # the block leaves reset on the second edge after rst_n rises
            if self.reset_edges <= 2:
                for name in ("awready", "wready", "arready"):
                    if _bit(self.port[name]):
                        self._fail(f"{name} high {self.reset_edges} edge(s) after rst_n rose")

            # a response valid at this edge answers a request taken at an earlier edge
            if _bit(self.port["bvalid"]) and min(self.address_count, self.data_count) <= self.b_count:
                self._fail("bvalid without an outstanding write")
            if _bit(self.port["rvalid"]) and self.read_count <= self.r_count:
                self._fail("rvalid without an outstanding read")
            self._check_held("b", "bvalid", "bready", ["bresp"])
            self._check_held("r", "rvalid", "rready", ["rdata", "rresp"])

            if _bit(self.port["awvalid"]) and _bit(self.port["awready"]):
                self.address_count += 1
            if _bit(self.port["wvalid"]) and _bit(self.port["wready"]):
                self.data_count += 1
            if _bit(self.port["arvalid"]) and _bit(self.port["arready"]):
                self.read_count += 1
            if _bit(self.port["bvalid"]) and _bit(self.port["bready"]):
                self.b_count += 1
                self.writes += 1
            if _bit(self.port["rvalid"]) and _bit(self.port["rready"]):
                self.r_count += 1
                self.reads += 1

            # one write and one read at a time
            if min(self.address_count, self.data_count) - self.b_count > 1:
                self._fail("a second write was accepted before the first was answered")
            if self.read_count - self.r_count > 1:
                self._fail("a second read was accepted before the first was answered")
