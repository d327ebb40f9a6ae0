# Open-ended line-rate traffic on the twin lanes of a venue

import cocotb
from cocotb.queue import Queue
from pyuvm import uvm_sequence

from env import line_rate_pause

QUEUED_FRAMES = 2


class FeedSequence(uvm_sequence):
    """Sends the items of a queue on one lane until it takes None."""

    def __init__(self, name, queue):
        super().__init__(name)
        self.queue = queue

    async def body(self):
        while True:
            item = await self.queue.get()
            if item is None:
                return
            await self.start_item(item)
            await self.finish_item(item)


class VenueFeed:
    """Frames of one record each, made when the lanes have room, so a record is built at most a few frames
    before it goes on the wire. choose(venue) gives the next record, or None to send nothing for a while."""

    def __init__(self, test, venue, choose):
        self.test = test
        self.venue = venue
        self.choose = choose
        self.lanes = (2 * venue, 2 * venue + 1)
        self.queues = {lane: Queue(maxsize=1) for lane in self.lanes}
        self.running = False
        self.items = []
        self.task = None

    def start(self):
        test = self.test
        for lane in self.lanes:
            source = test.env.lanes[lane].driver.source
            source.set_pause_generator(line_rate_pause())
            source.queue_occupancy_limit_frames = QUEUED_FRAMES
            sequence = FeedSequence(f"lane{lane}_feed", self.queues[lane])
            test.pending.append(cocotb.start_soon(sequence.start(test.env.lanes[lane].sequencer)))
        self.running = True
        self.task = cocotb.start_soon(self._run())

    async def stop(self):
        self.running = False
        await self.task
        for lane in self.lanes:
            await self.queues[lane].put(None)

    async def _run(self):
        universe = self.test.universe
        while self.running:
            record = self.choose(self.venue)
            if record is None:
                await cocotb.triggers.ClockCycles(self.test.dut.clk, 10)
                continue
            for lane in self.lanes:
                item = self.test.item(lane, universe.frame(lane, [record]), idle_after=None)
                self.items.append(item)
                await self.queues[lane].put(item)

    def period(self, lane):
        """Average cycles between frame starts on a lane."""
        starts = [item.start_cycle for item in self.items if item.lane == lane and item.start_cycle is not None]
        return (starts[-1] - starts[0]) / (len(starts) - 1) if len(starts) > 1 else None
