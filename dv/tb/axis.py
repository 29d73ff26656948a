"""AXI4-Stream LLR source and stream monitor."""

import random
from collections import deque
from dataclasses import dataclass, field

import cocotb
from cocotb.triggers import Event, FallingEdge, First, ReadOnly, RisingEdge
from cocotb.utils import get_sim_time

LLRS_PER_BEAT = 8


class AxisProtocolError(AssertionError):
    pass


async def _wait_high(signal):
    """Returns once signal is high in this time step or later, without waking every cycle."""
    await ReadOnly()
    if not _bit(signal):
        await RisingEdge(signal)


def _bit(signal):
    try:
        return int(signal.value) & 1
    except ValueError:
        # only a gate-level netlist has X or Z here
        raise AxisProtocolError(f"{signal._name} is {signal.value} at {get_sim_time('ns')} ns") from None


def pack_beats(llrs, beats=None):
    """Eight signed LLR bytes a beat, LLR 8j + i in byte i of beat j, padded with zeros."""
    count = -(-len(llrs) // LLRS_PER_BEAT) if beats is None else beats
    padded = list(llrs) + [0] * (count * LLRS_PER_BEAT - len(llrs))
    words = []
    for beat in range(count):
        word = 0
        for lane in range(LLRS_PER_BEAT):
            word |= (padded[beat * LLRS_PER_BEAT + lane] & 0xFF) << (8 * lane)
        words.append(word)
    return words


@dataclass
class Packet:
    llrs: list
    tag: int
    beats: int = None
    accepted: int = 0
    presented_cycle: int = None
    first_cycle: int = None
    last_cycle: int = None
    done: Event = field(default_factory=Event)

    def words(self):
        return pack_beats(self.llrs, self.beats)


class AxisSource:
    """Sends queued packets with seeded random tvalid gaps and holds each beat until tready."""

    def __init__(self, dut, clock, prefix="s_axis", seed=1, gap_percent=0, cycle_counter=None):
        self.clock = clock
        self.tdata = getattr(dut, f"{prefix}_tdata")
        self.tuser = getattr(dut, f"{prefix}_tuser")
        self.tlast = getattr(dut, f"{prefix}_tlast")
        self.tvalid = getattr(dut, f"{prefix}_tvalid")
        self.tready = getattr(dut, f"{prefix}_tready")
        self.random = random.Random(seed)
        self.gap_percent = gap_percent
        self.cycles = cycle_counter or (lambda: 0)
        self.queue = deque()
        self.wake = Event()
        self.sent_beats = 0
        self.idle_event = Event()
        self.idle_event.set()
        self._drive_idle()
        self._task = cocotb.start_soon(self._run())

    def _drive_idle(self):
        self.tvalid.value = 0
        self.tlast.value = 0
        self.tdata.value = 0
        self.tuser.value = 0

    def send_nowait(self, packet):
        self.queue.append(packet)
        self.idle_event.clear()
        self.wake.set()
        return packet

    async def send(self, packet):
        self.send_nowait(packet)
        await packet.done.wait()
        return packet

    def abort(self):
        """Drops the packet in flight and the queue, as a reset of the stream source does."""
        self._task.cancel()
        self.queue.clear()
        self._drive_idle()
        self.idle_event.set()
        self._task = cocotb.start_soon(self._run())

    async def _run(self):
        while True:
            while not self.queue:
                self.idle_event.set()
                self.wake.clear()
                await self.wake.wait()
            packet = self.queue[0]
            words = packet.words()
            for index, word in enumerate(words):
                while self.gap_percent and self.random.randrange(100) < self.gap_percent:
                    self.tvalid.value = 0
                    await RisingEdge(self.clock)
                self.tdata.value = word
                self.tuser.value = packet.tag if index == 0 else self.random.randrange(256)
                self.tlast.value = int(index == len(words) - 1)
                self.tvalid.value = 1
                if index == 0:
                    packet.presented_cycle = self.cycles()
                while True:
                    await RisingEdge(self.clock)
                    if _bit(self.tready):
                        break
                    await _wait_high(self.tready)
                packet.accepted += 1
                self.sent_beats += 1
                if index == 0:
                    packet.first_cycle = self.cycles()
                self.tvalid.value = 0
            packet.last_cycle = self.cycles()
            self.queue.popleft()
            packet.done.set()


class AxisMonitor:
    """Counts accepted beats and packets at the port and checks tready during reset."""

    def __init__(self, dut, clock, reset, prefix="s_axis"):
        self.clock = clock
        self.reset = reset
        self.tvalid = getattr(dut, f"{prefix}_tvalid")
        self.tready = getattr(dut, f"{prefix}_tready")
        self.tlast = getattr(dut, f"{prefix}_tlast")
        self.tdata = getattr(dut, f"{prefix}_tdata")
        self.beats = 0
        self.packets = 0
        self.errors = []
        self.reset_edges = 0
        self._held = None
        self._task = cocotb.start_soon(self._run())

    def _fail(self, message):
        self.errors.append(message)
        raise AxisProtocolError(message)

    async def _run(self):
        while True:
            # sleep while nothing moves; our own source never changes a beat before tready
            if self.reset_edges > 2:
                await ReadOnly()
                if _bit(self.reset) and not _bit(self.tvalid):
                    await First(RisingEdge(self.tvalid), FallingEdge(self.reset))
                elif _bit(self.reset) and not _bit(self.tready):
                    await First(RisingEdge(self.tready), FallingEdge(self.reset))
            await RisingEdge(self.clock)
            if not _bit(self.reset):
                self.reset_edges = 0
                self._held = None
                if _bit(self.tready):
                    self._fail("tready high while rst_n is low")
                continue
            self.reset_edges += 1
            if self.reset_edges <= 2 and _bit(self.tready):
                self._fail(f"tready high {self.reset_edges} edge(s) after rst_n rose")

            # our own source must hold a beat until it is taken
            valid = _bit(self.tvalid)
            beat = (int(self.tdata.value), _bit(self.tlast))
            if self._held is not None and (not valid or beat != self._held):
                self._fail("stream source changed a beat before tready")
            ready = _bit(self.tready)
            if valid and ready:
                self.beats += 1
                self.packets += beat[1]
            self._held = beat if valid and not ready else None
