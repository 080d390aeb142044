import collections
import random

import cocotb
from cocotb.triggers import RisingEdge

OKAY = 0
SLVERR = 2
DECERR = 3


class Burst:
    def __init__(self, address, length, due):
        self.address = address
        self.length = length
        self.due = due
        self.beat = 0


class AxiMemory:
    """AXI4 read responder that keeps up to max_outstanding bursts in service at once.

    Each accepted burst waits its own random latency, then its beats follow in order with
    random RVALID gaps. Beats whose 8-byte address is in errors answer with that RRESP.
    The memory is reset with the block, so every burst in service is dropped on rst_ni low.
    """

    def __init__(self, dut, size, prefix="m_axi", seed=1, max_outstanding=8):
        self.dut = dut
        self.clock = dut.clk_i
        self.reset = dut.rst_ni
        self.bus = {name: getattr(dut, f"{prefix}_{name}") for name in (
            "arid", "araddr", "arlen", "arvalid", "arready", "rid", "rdata", "rresp", "rlast",
            "rvalid", "rready")}
        self.memory = bytearray(size)
        self.random = random.Random(seed)
        self.max_outstanding = max_outstanding
        self.errors = {}

        self.latency = (2, 12)
        self.arready_gap = 0.3
        self.rvalid_gap = 0.3
        self.gap_burst = 6

        self.bursts = collections.deque()
        self.accepted = 0
        self.completed = 0
        self.beats = 0
        self.error_beats_sent = 0
        self.error_outstanding = []  # bursts in service when each error beat was taken
        self.most_outstanding = 0
        self.accept_log = []  # (cycle, address, ARLEN) of every accepted burst
        self.cycle = 0
        self._ar_pause = 0
        self._r_pause = 0
        self._clear()
        cocotb.start_soon(self._run())

    # CONTENTS
    def read(self, address, length):
        return bytes(self.memory[address:address + length])

    def write(self, address, data):
        self.memory[address:address + len(data)] = data

    def inject_error(self, address, response=SLVERR):
        self.errors[address & ~7] = response

    # TIMING
    def set_read_latency(self, probability, burst=8, latency=None):
        """Gap probability of ARREADY and RVALID; latency is (lowest, highest) cycles a burst."""
        self.arready_gap = probability
        self.rvalid_gap = probability
        self.gap_burst = max(1, burst)
        if latency is not None:
            self.latency = latency

    @property
    def outstanding(self):
        return len(self.bursts)

    # BUS
    def _clear(self):
        self.bus["arready"].value = 0
        self.bus["rvalid"].value = 0
        self.bus["rlast"].value = 0
        self.bus["rresp"].value = 0
        self.bus["rdata"].value = 0
        self.bus["rid"].value = 0

    def _gap(self, probability, attribute):
        pause = getattr(self, attribute)
        if pause:
            setattr(self, attribute, pause - 1)
            return True
        if probability > 0 and self.random.random() < probability:
            setattr(self, attribute, self.random.randint(1, self.gap_burst) - 1)
            return True
        return False

    async def _run(self):
        bus = self.bus
        offering = False
        while True:
            await RisingEdge(self.clock)
            self.cycle += 1
            if not self.reset.value:
                self.bursts.clear()
                offering = False
                self._clear()
                continue

            # handshakes of the edge
            if bus["arvalid"].value and bus["arready"].value:
                low, high = self.latency
                burst = Burst(int(bus["araddr"].value), int(bus["arlen"].value),
                              self.cycle + self.random.randint(low, high))
                self.bursts.append(burst)
                self.accepted += 1
                self.accept_log.append((self.cycle, burst.address, burst.length))
                self.most_outstanding = max(self.most_outstanding, len(self.bursts))
            if offering and bus["rready"].value:
                head = self.bursts[0]
                self.beats += 1
                if int(bus["rresp"].value) != OKAY:
                    self.error_beats_sent += 1
                    self.error_outstanding.append(len(self.bursts))
                head.beat += 1
                if head.beat > head.length:
                    self.bursts.popleft()
                    self.completed += 1
                offering = False

            # next offers
            room = len(self.bursts) < self.max_outstanding
            bus["arready"].value = int(room and not self._gap(self.arready_gap, "_ar_pause"))
            if not offering:
                ready = self.bursts and self.bursts[0].due <= self.cycle
                if ready and not self._gap(self.rvalid_gap, "_r_pause"):
                    head = self.bursts[0]
                    address = head.address + 8 * head.beat
                    bus["rdata"].value = int.from_bytes(self.read(address, 8), "little")
                    bus["rresp"].value = self.errors.get(address, OKAY)
                    bus["rlast"].value = int(head.beat == head.length)
                    bus["rid"].value = 0
                    bus["rvalid"].value = 1
                    offering = True
                else:
                    bus["rvalid"].value = 0
                    bus["rlast"].value = 0
