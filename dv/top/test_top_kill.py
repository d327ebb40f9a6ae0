# Top-level tests, kill reasons and bank merges

import cocotb
import pyuvm
from cocotb.triggers import ClockCycles, RisingEdge

from bankmon import BankMonitor
from bench import TopTest, bit
from env import LaneAgent, LaneItem, NavMonitor, Scoreboard, TopEnv, TriggerMonitor, cycle_now
from model import BasketConfig, LaneTiming
from model.records import RECORD_BYTES
from regs import COUNTERS, IRQ_FRAME_KILL, counter_address
from scenario import Universe, SLICES
from steps import P, Steps, pair
from wire import HEADER_BYTES, VLAN_BYTES, FrameFaults

BEAT_BYTES = 16
FCS_BYTES = 4
DEFAULT_MAX_FRAME = 1522
QUIET = 1 << 40
BUY = 0


class TimedBoard(Scoreboard):
    """Passes the lane timing that a test gives a frame on to the model."""

    def frame(self, item):
        timing = getattr(item, "timing", None)
        item.frame = self.model.frame(item.lane, item.wire.data, item.wire.mac_error, timing)
        item.frame.source = item
        if self.watchdog:
            self.watchdog.progress()


class KillEnv(TopEnv):
    def build_phase(self):
        self.lanes = [LaneAgent(f"lane{lane}", self) for lane in range(4)]
        self.triggers = TriggerMonitor("triggers", self)
        self.navs = NavMonitor("navs", self)
        self.board = TimedBoard("board", self)


class KillTest(TopTest, Steps):
    """One kill reason on one copy of a venue, and the twin copy that must win afterwards."""

    venue = 0
    killed_copy = 0
    basket = 5

    def build_phase(self):
        self.env = KillEnv("env", self)

    @property
    def killed_lane(self):
        return 2 * self.venue + self.killed_copy

    @property
    def twin_lane(self):
        return 2 * self.venue + 1 - self.killed_copy

    @property
    def venue_lanes(self):
        return (2 * self.venue, 2 * self.venue + 1)

    # Venue setup
    async def open_venue(self):
        u = self.universe = Universe(seed=40 + 2 * self.venue + self.killed_copy)
        pair(u, self.basket, member="L", etf="E", weight=10, cu=10, buy=1, sell=QUIET, venue=self.venue)
        pair(u, self.basket + 8, member="M", etf="E", weight=3, cu=3, buy=QUIET, sell=QUIET, venue=self.venue,
             channel=2)
        await self.bring_up(u)
        await self.frame([u.quote("E", P - 200, P + 50)], lanes=self.venue_lanes)
        await self.frame([u.quote("L", P, P + 100), u.quote("M", P, P + 100)], lanes=self.venue_lanes)
        assert not self.triggers(), "a trigger before the test frames"

    async def set_register(self, name, value, field):
        await self.env.host.write(name, value)
        for lane_filter in self.universe.filters:
            setattr(lane_filter, field, value)

    # Kill checks
    async def kill_counts(self, reason):
        host = self.env.host
        return [await host.read(counter_address("parse", lane, reason)) for lane in self.venue_lanes]

    async def expect_counted(self, reason, count=1):
        counts = await self.kill_counts(reason)
        self.say(f"{reason} on lanes {self.venue_lanes}: {counts}")
        want = [0, 0]
        want[self.killed_copy] = count
        assert counts == want, f"{reason} counts {counts}, expected {want}"
        status = await self.env.host.read("IRQ_STATUS")
        assert status & IRQ_FRAME_KILL, f"IRQ_STATUS {status:#x} has no frame kill"

    async def track_counts(self, lane):
        host = self.env.host
        return {name: await host.read(counter_address("track", lane, name)) for name in COUNTERS["track"][3]}

    async def expect_tracked(self, lane, before, **changes):
        """Sequencer counters of one lane moved by exactly the given amounts since before."""
        after = await self.track_counts(lane)
        moved = {name: after[name] - before[name] for name in after}
        self.say(f"sequencer counters of lane {lane} moved by {moved}")
        want = {name: changes.get(name, 0) for name in after}
        assert moved == want, f"sequencer counters of lane {lane} moved by {moved}, expected {want}"

    async def clear_kill_irq(self):
        await self.env.host.write("IRQ_STATUS", IRQ_FRAME_KILL)
        status = await self.env.host.read("IRQ_STATUS")
        assert not status & IRQ_FRAME_KILL, f"IRQ_STATUS {status:#x} kept the frame kill after its clear"

    async def expect_untouched(self, frame):
        """The killed frame left the legs and the baskets as the model has them, with no slot open."""
        errors = await self.check_baskets(sorted(self.universe.baskets))
        assert not errors, f"basket state after the kill: {errors[0]}"
        host = self.env.host
        for name in ("L", "M", "E"):
            item = self.universe.instruments[name]
            leg = await host.read_leg_state(item.slice, item.leg)
            want = self.model.tables.legs[(item.slice, item.leg)]
            got = (leg["bid"], leg["ask"], leg["counted_fresh"], leg["speculative"])
            assert got == (want.bid, want.ask, int(want.fresh), 0), f"leg {name} after the kill: {leg}"

        # Check that anything the killed frame fired was followed by its kill
        if frame.tag is not None:
            kinds = [m.kind for m in self.env.board.messages if m.tag == frame.tag]
            assert 1 not in kinds, f"the killed frame's tag {frame.tag:#04x} got a commit"
            assert not kinds or kinds[-1] == 2, f"the killed frame's tag {frame.tag:#04x} ends with {kinds}"
            self.say(f"killed frame tag {frame.tag:#04x}: {kinds.count(0)} provisional triggers, "
                     f"{kinds.count(2)} kill messages")

    def buys_of(self, item):
        return [m for m in self.triggers() if m.tag == item.frame.tag and m.basket == self.basket and m.side == BUY]

    async def expect_twin_wins(self, items):
        fired = [m for item in items for m in self.buys_of(item)]
        self.say(f"twin copy made {len(fired)} buys on basket {self.basket}")
        assert len(fired) == 1, f"the twin copy must fire basket {self.basket} once, saw {len(fired)}"
        item = self.universe.instruments["L"]
        leg = await self.env.host.read_leg_state(item.slice, item.leg)
        assert (leg["bid"], leg["ask"]) == (P + 100, P + 200), f"leg L after the twin copy: {leg}"

    async def after_traffic(self):
        """Prices after the kill: the member falls, the ETF moves, and the member rises again."""
        u = self.universe
        await self.frame([u.quote("L", P - 300, P - 200)], lanes=self.venue_lanes)
        await self.frame([u.quote("E", P - 100, P + 20), u.quote("M", P + 7, P + 9)], lanes=self.venue_lanes)
        before = len(self.triggers())
        await self.frame([u.quote("L", P + 50, P + 60)], lanes=self.venue_lanes)
        fired = self.triggers()[before:]
        self.say(f"after the kill: {len(fired)} triggers from the last tick")
        assert len(fired) == 1 and fired[0].price == P + 20, f"expected one buy at {P + 20}, saw {fired}"

    # Drive a lane by hand to place a pause on an exact beat
    async def drive(self, lane, wire, pauses):
        dut = self.dut
        source = self.env.lanes[lane].driver.source
        assert source.idle(), f"lane {lane} is busy"
        item = LaneItem(lane, wire)
        item.timing = LaneTiming(pauses=dict(pauses))
        self.env.board.frame(item)
        data = wire.data
        beats = [data[start:start + BEAT_BYTES] for start in range(0, len(data), BEAT_BYTES)]
        port = {name: getattr(dut, f"s{lane}_axis_{name}") for name in ("tdata", "tkeep", "tlast", "tuser",
                                                                         "tvalid", "tready")}
        for index, chunk in enumerate(beats):
            last = index == len(beats) - 1
            port["tdata"].value = int.from_bytes(chunk, "little")
            port["tkeep"].value = (1 << len(chunk)) - 1
            port["tlast"].value = int(last)
            port["tuser"].value = int(last and wire.mac_error)
            port["tvalid"].value = 1
            await RisingEdge(dut.clk)
            assert bit(port["tready"]) == 1, f"lane {lane} refused beat {index}"
            if index in pauses:
                port["tvalid"].value = 0
                await ClockCycles(dut.clk, pauses[index])
        port["tvalid"].value = 0
        port["tlast"].value = 0
        port["tuser"].value = 0
        return item


@pyuvm.test()
class LengthKillCopyATest(KillTest):
    """A UDP length and an IPv4 total length that disagree kill the A copy before any record, and the B copy
    wins."""

    async def scenario(self):
        await self.open_venue()
        u = self.universe
        await self.clear_kill_irq()
        records = [u.quote("L", P + 100, P + 200)]
        messages = len(self.env.board.messages)
        before = {lane: await self.track_counts(lane) for lane in self.venue_lanes}
        wrong_udp = FrameFaults(udp_length=8 + 32 * len(records) + 4)
        items = await self.frame(records, lanes=(self.killed_lane,), faults=wrong_udp)
        assert items[0].frame.number is None, "a length kill must not number the frame"
        await self.expect_counted("KILL_LENGTH")
        assert len(self.env.board.messages) == messages, "the killed frame sent a message"
        await self.expect_untouched(items[0].frame)

        # Kill again with only the IPv4 total length wrong
        wrong_ip = FrameFaults(ip_length=20 + 8 + 32 * len(records) + 32)
        await self.frame(records, lanes=(self.killed_lane,), faults=wrong_ip)
        counts = await self.kill_counts("KILL_LENGTH")
        assert counts[self.killed_copy] == 2, f"KILL_LENGTH counts {counts} after the second frame"
        assert len(self.env.board.messages) == messages, "the killed frame sent a message"

        twin = await self.frame(records, lanes=(self.twin_lane,))
        await self.expect_twin_wins(twin)
        await self.expect_tracked(self.killed_lane, before[self.killed_lane])
        await self.expect_tracked(self.twin_lane, before[self.twin_lane], APPLIED=1)

        # Fire from the killed lane, whose next frame takes the number the killed frames left unused
        await self.frame([u.quote("L", P - 300, P - 200)], lanes=self.venue_lanes)
        rise = await self.frame([u.quote("L", P + 100, P + 200)], lanes=(self.killed_lane,))
        fired = self.buys_of(rise[0])
        self.say(f"killed lane's next frame has tag {rise[0].frame.tag:#04x} and made {len(fired)} buys")
        assert len(fired) == 1, "the killed lane's next frame must fire under its own tag"
        await self.after_traffic()


@pyuvm.test()
class LengthKillCopyBTest(LengthKillCopyATest):
    """The same on the B copy of venue 1."""

    venue = 1
    killed_copy = 1


@pyuvm.test()
class MaxLengthKillCopyATest(KillTest):
    """A frame past MAX_FRAME is killed after seven records were queued, and the B copy wins in a frame of
    exactly MAX_FRAME bytes and a short one."""

    max_frame = 300

    async def scenario(self):
        await self.open_venue()
        u = self.universe
        await self.set_register("MAX_FRAME", self.max_frame, "max_frame_bytes")
        await self.clear_kill_irq()

        # Cross MAX_FRAME on beat 18 of a 366-byte frame, after the price fields of records 0 to 6
        channel = u.instruments["L"].channel
        records = [u.quote("L", P + 100, P + 200)] + [u.heartbeat(self.venue, channel) for _ in range(9)]
        before = {lane: await self.track_counts(lane) for lane in self.venue_lanes}
        items = await self.frame(records, lanes=(self.killed_lane,))
        frame = items[0].frame
        assert frame.outcome.pushed == 7, f"the model queued {frame.outcome.pushed} records"
        await self.expect_counted("KILL_MAXLEN")
        await self.expect_untouched(frame)

        # Split the queued records between applied and killed, as the kill found them in the sequencer
        after = await self.track_counts(self.killed_lane)
        moved = {name: after[name] - before[self.killed_lane][name] for name in after}
        self.say(f"sequencer counters of lane {self.killed_lane} moved by {moved}")
        assert moved["APPLIED"] + moved["HEARTBEAT"] + moved["KILLED"] == 7 and moved["APPLIED"] <= 1, \
            f"the seven queued records moved the sequencer counters by {moved}"
        assert moved["DUPLICATE"] == moved["GAP"] == moved["BAD_CHANNEL"] == moved["BAD_TYPE"] == 0

        # Send the twin copy as a frame of exactly MAX_FRAME bytes, padding included, and the rest
        unpadded = HEADER_BYTES + 7 * RECORD_BYTES + FCS_BYTES
        padded = u.frame(self.twin_lane, records[:7], FrameFaults(extra=self.max_frame - unpadded))
        assert len(padded.data) == self.max_frame
        twin = [self.item(self.twin_lane, padded)]
        await self.send(twin)
        await ClockCycles(self.dut.clk, self.settle_cycles)
        twin += await self.frame(records[7:], lanes=(self.twin_lane,))
        await self.expect_twin_wins(twin)
        await self.expect_counted("KILL_MAXLEN")
        await self.expect_tracked(self.twin_lane, before[self.twin_lane], APPLIED=1, HEARTBEAT=9)
        await self.set_register("MAX_FRAME", DEFAULT_MAX_FRAME, "max_frame_bytes")
        await self.after_traffic()


@pyuvm.test()
class MaxLengthKillCopyBTest(MaxLengthKillCopyATest):
    """The same on the B copy of venue 1."""

    venue = 1
    killed_copy = 1


@pyuvm.test()
class OverflowKillCopyATest(KillTest):
    """Records pile up behind a head that waits for its frame's verdict until the lane queue overflows."""

    blocking_channel = 9
    fillers = 70
    max_frame = 4096
    reason = "KILL_OVERFLOW"

    async def scenario(self):
        await self.open_venue()
        u = self.universe
        await self.set_register("MAX_FRAME", self.max_frame, "max_frame_bytes")
        await self.clear_kill_irq()
        before = {lane: await self.track_counts(lane) for lane in self.venue_lanes}

        # Block the lane head with the first record of an unsynchronized channel, which waits for the verdict
        records = [u.quote("L", P + 100, P + 200)]
        records += [u.heartbeat(self.venue, self.blocking_channel) for _ in range(self.fillers)]
        wire = u.frame(self.killed_lane, records)
        item = self.item(self.killed_lane, wire)
        item.timing = LaneTiming(blocked_from=1)
        await self.send([item])
        await ClockCycles(self.dut.clk, self.settle_cycles)
        frame = item.frame
        self.say(f"the model queued {frame.outcome.pushed} of {len(records)} records before the kill")
        assert (frame.outcome.reason, frame.outcome.pushed) == (self.reason, 1 + 64)
        await self.expect_counted(self.reason)
        for other in {"KILL_OVERFLOW", "KILL_MAXLEN"} - {self.reason}:
            counts = await self.kill_counts(other)
            assert counts == [0, 0], f"{other} counts {counts} beside {self.reason}"
        await self.expect_untouched(frame)

        # Check that the quote left the lane at once and the 64 records behind the head were killed there
        await self.expect_tracked(self.killed_lane, before[self.killed_lane], APPLIED=1, KILLED=64)

        # Send the twin copy in two frames, each short enough to wait for its own verdict
        half = len(records) // 2
        twin = await self.frame(records[:half], lanes=(self.twin_lane,))
        twin += await self.frame(records[half:], lanes=(self.twin_lane,))
        await self.expect_twin_wins(twin)
        channel = await self.env.host.read_channel(self.venue, self.blocking_channel)
        self.say(f"channel {self.venue}/{self.blocking_channel} after the twin copy: {channel}")
        assert channel["synced"] == 1 and channel["C"] == records[-1].seq + 1, "the twin copy did not apply"
        await self.expect_tracked(self.twin_lane, before[self.twin_lane], APPLIED=1, HEARTBEAT=self.fillers)
        await self.set_register("MAX_FRAME", DEFAULT_MAX_FRAME, "max_frame_bytes")
        await self.after_traffic()


@pyuvm.test()
class OverflowKillCopyBTest(OverflowKillCopyATest):
    """The same on the B copy of venue 1."""

    venue = 1
    killed_copy = 1


@pyuvm.test()
class OverflowMeetsMaxLengthTest(OverflowKillCopyATest):
    """The record that would overflow the queue ends its price fields on the beat that crosses MAX_FRAME, and the
    maximum-length kill, listed first, counts."""

    max_frame = 2150
    reason = "KILL_MAXLEN"


@pyuvm.test()
class TimeoutKillCopyATest(KillTest):
    """A frame stalls inside its records, the timer kills it, and the twin copy waiting on its owner applies."""

    timeout = 100

    async def scenario(self):
        await self.open_venue()
        u = self.universe
        await self.set_register("FRAME_TIMEOUT", self.timeout, "frame_timeout")
        await self.clear_kill_irq()
        channel = u.instruments["L"].channel

        # Pause for one cycle less than the timeout without a kill
        short = u.frame(self.killed_lane, [u.heartbeat(self.venue, channel) for _ in range(3)])
        item = await self.drive(self.killed_lane, short, {5: self.timeout - 1})
        await ClockCycles(self.dut.clk, self.settle_cycles)
        assert item.frame.verdict == "commit"
        counts = await self.kill_counts("KILL_TIMEOUT")
        assert counts == [0, 0], f"a pause of {self.timeout - 1} cycles counted KILL_TIMEOUT {counts}"
        status = await self.env.host.read("IRQ_STATUS")
        assert not status & IRQ_FRAME_KILL, f"IRQ_STATUS {status:#x} shows a kill after a committed frame"

        # Stall for one cycle more than the timeout before any record, so the kill is only counted
        messages = len(self.env.board.messages)
        beats = [u.heartbeat(self.venue, channel) for _ in range(3)]
        item = await self.drive(self.killed_lane, u.frame(self.killed_lane, beats), {2: self.timeout + 1})
        await ClockCycles(self.dut.clk, self.settle_cycles)
        assert item.frame.number is None, "the model numbered a frame killed before its first record"
        await self.expect_counted("KILL_TIMEOUT")
        assert len(self.env.board.messages) == messages, "a frame killed before its first record sent a message"
        await self.frame(beats, lanes=(self.twin_lane,))
        await self.clear_kill_irq()

        # Stall after beat 7, once records 0 and 1 have their price fields in, and send the twin meanwhile
        records = [u.quote("L", P + 100, P + 200)] + [u.heartbeat(self.venue, channel) for _ in range(5)]
        wire = u.frame(self.killed_lane, records)
        frames_before = await self.env.host.read(counter_address("parse", self.killed_lane, "FRAME"))
        before = {lane: await self.track_counts(lane) for lane in self.venue_lanes}
        start = cycle_now()
        stalled = cocotb.start_soon(self.drive(self.killed_lane, wire, {7: 4 * self.timeout}))
        await ClockCycles(self.dut.clk, 30)
        twin = self.item(self.twin_lane, u.frame(self.twin_lane, records))
        await self.send([twin])

        # Check in the pause that the kill released the twin at once, while its count waits for tlast
        await ClockCycles(self.dut.clk, max(1, start + 8 + 2 * self.timeout - cycle_now()))
        early = len(self.buys_of(twin))
        counts = await self.kill_counts("KILL_TIMEOUT")
        frames = await self.env.host.read(counter_address("parse", self.killed_lane, "FRAME"))
        self.say(f"in the pause: twin buys {early}, KILL_TIMEOUT {counts}, FRAME {frames_before} -> {frames}")
        assert not stalled.done(), "the pause ended before the checks inside it"
        assert early == 1, "the timeout kill did not release the twin copy before the frame's end"
        want = [1, 1]
        want[self.twin_lane % 2] = 0
        assert counts == want and frames == frames_before, "the killed frame counted before its tlast"
        item = await stalled
        await ClockCycles(self.dut.clk, self.settle_cycles)
        frame = item.frame
        assert frame.verdict == "kill" and frame.outcome.pushed == 2, f"model outcome {frame.outcome}"
        await self.expect_counted("KILL_TIMEOUT", 2)
        await self.expect_twin_wins([twin])
        await self.expect_untouched(frame)
        await self.expect_tracked(self.killed_lane, before[self.killed_lane], APPLIED=1, HEARTBEAT=1)
        await self.expect_tracked(self.twin_lane, before[self.twin_lane], APPLIED=1, HEARTBEAT=5)

        # Turn the timer off and stall far longer
        await self.set_register("FRAME_TIMEOUT", 0, "frame_timeout")
        long = u.frame(self.killed_lane, [u.heartbeat(self.venue, channel) for _ in range(3)])
        item = await self.drive(self.killed_lane, long, {5: 30 * self.timeout})
        await ClockCycles(self.dut.clk, self.settle_cycles)
        assert item.frame.verdict == "commit"
        await self.expect_counted("KILL_TIMEOUT", 2)
        await self.set_register("FRAME_TIMEOUT", 1024, "frame_timeout")
        await self.after_traffic()


@pyuvm.test()
class TimeoutKillCopyBTest(TimeoutKillCopyATest):
    """The same on the B copy of venue 1."""

    venue = 1
    killed_copy = 1


@pyuvm.test()
class EarlyEndTest(KillTest):
    """Frames of 64 bytes or more with a 60-byte IPv4 header end before UDP byte 8, and each counts the reason that
    its beats show first."""

    option_bytes = 40
    udp_at = HEADER_BYTES - 8 + option_bytes

    def shapes(self):
        """Label, VLAN, cut and faults of each frame, with the cut given for an untagged frame."""
        udp = self.udp_at
        return [
            ("wrong protocol", None, 70, dict(ip_protocol=6)),
            ("wrong protocol and checksum", 0, udp, dict(ip_protocol=6, ip_checksum=True)),
            ("wrong checksum", None, udp, dict(ip_checksum=True)),
            ("wrong checksum, header cut", None, udp - 1, dict(ip_checksum=True)),
            ("wrong port", None, udp + 4, dict(udp_port=7)),
            ("wrong port", 0, udp + 7, dict(udp_port=7)),
            ("wrong UDP length", None, udp + 6, dict(udp_length=8 + 32 + 4)),
            ("wrong IPv4 length", 0, udp + 6, dict(ip_length=60 + 8 + 32 + 32)),
            ("no records", None, udp + 6, dict(udp_length=8, ip_length=60 + 8)),
            ("good header", None, 64, {}),
            ("good header", None, udp + 7, {}),
            ("good header", None, udp + 8, {}),
            ("wrong port", None, udp + 8, dict(udp_port=7)),
        ]

    async def parse_counts(self, lane):
        host = self.env.host
        return {name: await host.read(counter_address("parse", lane, name)) for name in COUNTERS["parse"][3]}

    async def scenario(self):
        await self.open_venue()
        u = self.universe
        lane = self.killed_lane
        records = [u.quote("L", P + 100, P + 200)]
        messages = len(self.env.board.messages)
        before = {twin: await self.track_counts(twin) for twin in self.venue_lanes}

        # Send each cut frame alone and compare the parser counters that moved with the model
        wrong = []
        for label, vlan, cut, faults in self.shapes():
            shift = 0 if vlan is None else VLAN_BYTES
            shape = FrameFaults(ip_options=self.option_bytes, cut=cut + shift, **faults)
            wire = u.frame(lane, records, shape, vlan=vlan)
            counts = await self.parse_counts(lane)
            item = self.item(lane, wire)
            await self.send([item])
            await ClockCycles(self.dut.clk, 100)
            after = await self.parse_counts(lane)
            moved = {name: after[name] - counts[name] for name in after if after[name] != counts[name]}
            want = dict(item.frame.outcome.events)
            tagged = "tagged" if vlan is not None else "untagged"
            self.say(f"{label}, {tagged}, {len(wire.data)} bytes, tuser {int(wire.mac_error)}: "
                     f"counters moved by {moved}, model {want}")
            if moved != want:
                wrong.append(f"{label} ({tagged}, {len(wire.data)} bytes): moved {moved}, expected {want}")
        assert not wrong, f"{len(wrong)} of {len(self.shapes())} cut frames counted wrong, first: {wrong[0]}"
        assert len(self.env.board.messages) == messages, "a cut frame sent a message"
        await self.expect_tracked(lane, before[lane])

        # Check that the lane still takes whole frames, ahead of its twin
        items = await self.frame(records, lanes=(self.killed_lane,))
        items += await self.frame(records, lanes=(self.twin_lane,))
        await self.expect_twin_wins(items)
        await self.expect_tracked(self.killed_lane, before[self.killed_lane], APPLIED=1)
        await self.expect_tracked(self.twin_lane, before[self.twin_lane], DUPLICATE=1)
        await self.after_traffic()


class MergeTest(TopTest, Steps):
    """Eight legs, one on each crossbar input, update one basket of the chosen bank in bursts."""

    bank = 1
    bursts = 3

    async def scenario(self):
        u = self.universe = Universe(seed=60 + self.bank)
        target = 16 + self.bank
        helpers = [number for number in range(16) if number % 8 != self.bank]
        members = []
        for slice_index in range(SLICES):
            for port in range(2):
                name = f"X{slice_index}{port}"
                u.instrument(name, port, slice_index, slice_index=slice_index)
                members.append((name, 1 + slice_index + 4 * port, False))

                # Put the target on entry 1 of the second leg, which the engine sends to its second input
                if port == 1:
                    u.basket(helpers[slice_index], [(name, 1, False)], None)
        u.instrument("E", 1, 9)
        u.basket(target, members, "E", cu=8, config=BasketConfig(True, QUIET, QUIET, 0))
        await self.bring_up(u)
        await self.frame([u.quote("E", P - 1000, P + 50)], lanes=(2,))
        await self.frame([u.quote(n, P, P + 100) for n, _, _ in members if n.endswith("0")], lanes=(0,))
        await self.frame([u.quote(n, P, P + 100) for n, _, _ in members if n.endswith("1")], lanes=(2,))

        monitor = BankMonitor(self.dut)
        runs = []
        for burst in range(self.bursts):
            step = 37 * (burst + 1)
            venue0 = [u.quote(n, P + step, P + 100 + 2 * step) for n, _, _ in members if n.endswith("0")]
            venue1 = [u.quote(n, P - step, P + 100 + step) for n, _, _ in members if n.endswith("1")]
            monitor.start()
            await self.send([self.item(0, u.frame(0, venue0)), self.item(2, u.frame(2, venue1))])
            await ClockCycles(self.dut.clk, 400)
            monitor.stop()
            edges = sorted(edge for edge, bank, kind, basket in monitor.updates
                           if bank == self.bank and kind == "tick" and basket == target)
            runs.append(longest_run(edges))
            errors = await self.check_baskets([target])
            assert not errors, f"burst {burst}: {errors[0]}"
            self.say(f"burst {burst}: {len(edges)} updates of basket {target} at bank {self.bank}, "
                     f"longest run on consecutive cycles {runs[-1]}")
            assert len(edges) == len(members), f"burst {burst}: {len(edges)} updates reached basket {target}"
        assert max(runs) >= 3, f"no three updates of basket {target} on consecutive cycles (runs {runs})"
        self.baskets_to_check = [target]


def longest_run(edges):
    best = run = 0
    previous = None
    for edge in edges:
        run = run + 1 if previous is not None and edge == previous + 1 else 1
        best = max(best, run)
        previous = edge
    return best


@pyuvm.test()
class MergeBank1Test(MergeTest):
    """Updates of basket 17 on consecutive cycles at bank 1."""

    bank = 1


@pyuvm.test()
class MergeBank6Test(MergeTest):
    """Updates of basket 22 on consecutive cycles at bank 6."""

    bank = 6


@pyuvm.test()
class MergeBank7Test(MergeTest):
    """Updates of basket 23 on consecutive cycles at bank 7."""

    bank = 7
