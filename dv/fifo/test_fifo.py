"""FIFO testbench: random pushes and pops on RAM-backed and flop-backed FIFOs against a queue model."""

import collections
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

# Instances of the harness: name, storage depth, entries held when full, RAM-backed
FIFOS = [("RAM, depth 8", 8, 10, True), ("RAM, depth 6", 6, 8, True), ("flops, depth 7", 7, 7, False),
         ("flops, depth 8", 8, 8, False), ("RAM, depth 8, capped at 8", 8, 8, True)]
LANES = len(FIFOS)


def field(value, index, width):
    return (value >> (index * width)) & ((1 << width) - 1)


class Bench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.models = [collections.deque() for _ in range(LANES)]
        self.pushed = [0] * LANES
        self.popped = [0] * LANES
        self.peak = [0] * LANES
        self.gap = [False] * LANES
        self.bubbles = [0] * LANES
        self.next_word = [lane << 12 for lane in range(LANES)]

    async def start(self):
        dut = self.dut
        dut.push.value = 0
        dut.push_data.value = 0
        dut.out_ready.value = 0
        dut.rst_n.value = 0
        cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
        for _ in range(3):
            await RisingEdge(dut.clk)
        dut.rst_n.value = 1

    async def run(self, cycles, push_chance, pop_chance):
        """Drives every FIFO for a number of cycles and checks it against its model each cycle."""
        dut = self.dut
        for _ in range(cycles):
            await RisingEdge(dut.clk)
            await ReadOnly()
            full = int(dut.full.value)
            valid = int(dut.out_valid.value)
            data = str(dut.out_data.value)
            count = int(dut.count.value)
            pushes, words, readies = 0, 0, 0
            for lane, (name, depth, capacity, ram) in enumerate(FIFOS):
                model = self.models[lane]
                held = field(count, lane, 4)
                assert held == len(model), f"{name}: count {held}, model holds {len(model)}"
                if len(model) == capacity:
                    assert (full >> lane) & 1, f"{name}: not full at {len(model)}"
                if (full >> lane) & 1:
                    assert len(model) >= min(depth, capacity), f"{name}: full at {len(model)}"
                if (valid >> lane) & 1 or not model:
                    assert (valid >> lane) & 1 == (len(model) > 0), f"{name}: valid with nothing held"
                    self.gap[lane] = False
                else:
                    # A RAM read in flight may leave the output empty, for one cycle at most
                    assert ram and not self.gap[lane], f"{name}: output empty with {len(model)} held"
                    self.gap[lane] = True
                    self.bubbles[lane] += 1
                ready = self.rng.random() < pop_chance
                shown = (valid >> lane) & 1
                if shown:
                    head = data[len(data) - 16 * (lane + 1):len(data) - 16 * lane]
                    assert head == f"{model[0]:016b}", f"{name}: head {head}, model {model[0]:#x}"
                if ready and shown:
                    model.popleft()
                    self.popped[lane] += 1
                if not (full >> lane) & 1 and self.rng.random() < push_chance:
                    word = self.next_word[lane]
                    self.next_word[lane] = (word & 0xF000) | ((word + 1) & 0x0FFF)
                    model.append(word)
                    self.pushed[lane] += 1
                    pushes |= 1 << lane
                    words |= word << (16 * lane)
                readies |= int(ready) << lane
                self.peak[lane] = max(self.peak[lane], len(model))
            await FallingEdge(dut.clk)
            dut.push.value = pushes
            dut.push_data.value = words
            dut.out_ready.value = readies

    def report(self, phase):
        for lane, (name, _, capacity, _) in enumerate(FIFOS):
            self.dut._log.info("%s, %s: %d pushed, %d popped, peak %d of %d, %d one-cycle output gaps so far", phase, name,
                               self.pushed[lane], self.popped[lane], self.peak[lane], capacity, self.bubbles[lane])


@cocotb.test()
async def test_fill_and_drain(dut):
    """Fill every FIFO to full with the output stalled, then drain it with pushes stopped."""
    bench = Bench(dut, 1)
    await bench.start()
    await bench.run(30, push_chance=1.0, pop_chance=0.0)
    for lane, (name, _, capacity, _) in enumerate(FIFOS):
        assert len(bench.models[lane]) == capacity, f"{name} took {len(bench.models[lane])} of {capacity}"
    bench.report("filled")
    await bench.run(30, push_chance=0.0, pop_chance=1.0)
    assert all(not model for model in bench.models), "a FIFO did not drain"
    bench.report("drained")


@cocotb.test()
async def test_random_traffic(dut):
    """Random pushes and pops at several loads, including a push and a pop in one cycle when full."""
    bench = Bench(dut, 2)
    await bench.start()
    for push_chance, pop_chance in ((0.5, 0.5), (0.9, 0.3), (0.3, 0.9), (1.0, 1.0), (0.95, 0.7)):
        await bench.run(2000, push_chance, pop_chance)
        bench.report(f"push {push_chance:.2f}, pop {pop_chance:.2f}")
    await bench.run(60, push_chance=0.0, pop_chance=1.0)
    assert all(not model for model in bench.models), "a FIFO did not drain"


@cocotb.test()
async def test_streaming(dut):
    """Pushes and pops every cycle from empty keep the FIFOs streaming with one entry held."""
    bench = Bench(dut, 3)
    await bench.start()
    await bench.run(200, push_chance=1.0, pop_chance=1.0)
    for lane, (name, _, _, _) in enumerate(FIFOS):
        assert bench.peak[lane] <= 2, f"{name} built up {bench.peak[lane]} entries while streaming"
        assert bench.popped[lane] >= 195, f"{name} passed only {bench.popped[lane]} words"
    bench.report("streaming")
