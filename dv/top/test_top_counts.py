# Top-level tests of the last sequence number and STALE counting

import pyuvm
from cocotb.triggers import ClockCycles

from bench import TopTest, bit
from ecc_rams import (IRQ_ECC_CORRECTED, IRQ_ECC_UNCORRECTABLE, LEG_STATE_WRITE_ALL, ProtectionChecks, ecc_counter,
                      list_pointers)
from env import cycle_now
from model.protection import LEG_CONFIG as MEM_LEG_CONFIG, leg_config
from regs import CHANNEL, IRQ_GAP, LEG_CONFIG, LEG_STATE, OP_READ, OP_WRITE, counter_address
from scenario import Universe
from steps import P, Steps

LAST_SEQ = 0xFFFFFFFF
CHANNEL_SYNCED = 1 << 80
LEG_STATE_DATA = (1 << 166) - 1
SWEEP = 40_960
POLL_CYCLES = 128
STALE_LIMIT = 2

# A tick is TIME_PRESCALE + 1 cycles at the reset prescale
TICK = 320


class CountTest(TopTest, Steps):
    """Helpers of the counting tests: host checks gathered into late errors, and polls of a counter."""

    cycle_budget = 300_000
    idle_budget = 60_000

    def expect(self, condition, text):
        if not condition:
            self.logger.error(text)
            self.late.append(text)

    async def final_checks(self):
        return self.late + await super().final_checks()

    def key(self, name):
        item = self.universe.instruments[name]
        return item.slice, item.leg

    async def leg_state(self, name):
        return await self.env.host.read_leg_state(*self.key(name))

    async def read_stale(self):
        host = self.env.host
        return [await host.read(counter_address("slice", index, "STALE")) for index in range(4)]

    def expected_stale(self):
        return [self.model.counters.bounds(("slice", index, "STALE"))[0] for index in range(4)]

    async def expect_stale(self, step):
        got, want = await self.read_stale(), self.expected_stale()
        self.say(f"{step}: STALE per slice {got}, expected {want}")
        self.expect(got == want, f"{step}: STALE per slice {got}, expected {want}")

    async def wait_for(self, read, until, limit, what):
        """Polls read() until until(value) holds or limit cycles have passed; returns the value and the cycle."""
        start = cycle_now()
        value = await read()
        while not until(value) and cycle_now() - start < limit:
            await ClockCycles(self.dut.clk, POLL_CYCLES)
            self.watchdog.progress()
            value = await read()
        self.say(f"{what}: {value} after {cycle_now() - start} cycles")
        return value, cycle_now()

    async def wait_until(self, cycle):
        while cycle_now() < cycle:
            await ClockCycles(self.dut.clk, min(1000, cycle - cycle_now()))
            self.watchdog.progress()


@pyuvm.test()
class SequenceTopDuplicateTest(CountTest):
    """The numbers 0xFFFFFFFE and 0xFFFFFFFF each apply once, and their twin copies count DUPLICATE."""

    async def scenario(self):
        self.late = []
        u = self.universe = Universe(seed=37, gap_hold=20)
        u.instrument("L", 0, 9)
        u.instrument("K", 0, 10)
        u.instrument("E", 0, 1)
        u.basket(0, [("L", 10, True)], "E", 10)
        u.basket(1, [("K", 4, True)], "E", 4)
        await self.bring_up(u)
        host = self.env.host
        await host.write("IRQ_ENABLE", IRQ_GAP)
        await self.frame([u.quote("E", P - 200, P + 50)], lanes=(0,))

        # Place channel 9 just below the top
        await self.write_channel(9, LAST_SEQ - 1)
        channel = await host.read_channel(0, 9)
        self.expect((channel["C"], channel["S"], channel["synced"]) == (LAST_SEQ - 1, LAST_SEQ - 1, 1),
                    f"channel 0/9 after its write: {channel}")

        # Send each number on lane 0, then the same record on lane 1 once it has committed
        for step, seq in enumerate((LAST_SEQ - 1, LAST_SEQ)):
            record = u.quote("L", P + 10 * step, P + 100 + 10 * step, seq=seq)
            await self.frame([record], lanes=(0,))
            channel = await host.read_channel(0, 9)
            self.say(f"seq {seq:#x} committed on lane 0, channel 0/9: {channel}")
            self.expect(channel["owned"] == 0, f"channel 0/9 still owned after seq {seq:#x}: {channel}")
            if seq < LAST_SEQ:
                self.expect(channel["C"] == channel["S"] == seq + 1, f"channel 0/9 after seq {seq:#x}: {channel}")
            await self.frame([record], lanes=(1,), settle=20 * u.gap_hold)
            await self.expect_lanes(f"twin copy of {seq:#x}", applied=(step + 2, 0), duplicate=(0, step + 1))
        channel = await host.read_channel(0, 9)
        self.say(f"channel 0/9 once {LAST_SEQ:#x} has been applied: {channel}")
        self.expect(channel["gap_epoch"] == 0, f"channel 0/9 gap epoch {channel['gap_epoch']}, expected 0")

        # Repeat 0xFFFFFFFF inside its own frame on channel 10
        await self.write_channel(10, LAST_SEQ)
        records = [u.quote("K", P + 30, P + 130, seq=LAST_SEQ), u.quote("K", P + 60, P + 160, seq=LAST_SEQ)]
        await self.frame(records, lanes=(0,), settle=20 * u.gap_hold)
        await self.expect_lanes("repeat within its frame", applied=(4, 0), duplicate=(1, 2))
        await self.frame(records, lanes=(1,), settle=20 * u.gap_hold)
        await self.expect_lanes("twin copy of the repeat", applied=(4, 0), duplicate=(1, 4))

        # Check that no gap was declared and that no leg is suspect
        await self.quiesce()
        irq = await host.read("IRQ_STATUS")
        self.expect(not irq & IRQ_GAP, f"IRQ_STATUS {irq:#x} has the gap bit")
        self.expect(bit(self.dut.irq) == 0, "irq is high with only the gap interrupt enabled")
        for name, channel_number in (("L", 9), ("K", 10)):
            leg = await self.leg_state(name)
            channel = await host.read_channel(0, channel_number)
            self.say(f"leg {name}: {leg}")
            self.expect(leg["gap_stamp"] == channel["gap_epoch"] == 0 and leg["counted_fresh"] == 1,
                        f"leg {name} is suspect or not counted fresh: {leg}, channel {channel}")
            bid = self.model.tables.legs[self.key(name)].bid
            self.expect(leg["bid"] == bid, f"leg {name} bid {leg['bid']}, expected {bid}")

    async def write_channel(self, number, seq):
        await self.env.host.table(CHANNEL, OP_WRITE, number, word=seq | CHANNEL_SYNCED)
        self.model.write_channel(0, number, seq)
        self.say(f"channel 0/{number} written with C = {seq:#x}")

    async def expect_lanes(self, step, applied, duplicate):
        """APPLIED and DUPLICATE of lanes 0 and 1, with GAP 0 on both."""
        host = self.env.host
        got = {}
        for name in ("APPLIED", "DUPLICATE", "GAP"):
            got[name] = tuple([await host.read(counter_address("track", lane, name)) for lane in (0, 1)])
        want = {"APPLIED": applied, "DUPLICATE": duplicate, "GAP": (0, 0)}
        self.say(f"{step}: lanes 0 and 1 count {got}")
        self.expect(got == want, f"{step}: lanes 0 and 1 count {got}, expected {want}")


@pyuvm.test()
class StaleAtStateWriteTest(CountTest):
    """A reference write to a leg past its limit counts no STALE; the scanner's visit counts it once."""

    cycle_budget = 400_000

    async def scenario(self):
        self.late = []
        u = self.universe = Universe(seed=38)
        members = [f"L{index}" for index in range(4)]
        for index, name in enumerate(members):
            u.instrument(name, 0, 0, slice_index=index)
        u.instrument("E", 0, 1)
        u.basket(0, [(name, 2, True) for name in members], "E", 8)
        tables = u.build_tables()
        for name in members:
            tables.legs[self.key(name)].config.stale_limit = STALE_LIMIT

        # Each reference write of the bring-up meets an update time of 0 that is past the limit
        await self.bring_up(u)
        self.say(f"time base at about {cycle_now() // TICK} ticks after the bring-up")
        await self.expect_stale("bring-up")
        for name in members:
            leg = await self.leg_state(name)
            if leg["stale"]:
                self.say(f"the scanner visited {name} before the end of the bring-up")
                self.model.mark_stale(self.key(name))
        await self.expect_stale("bring-up, flags read")
        await self.frame([u.quote("E", P - 200, P + 50)], lanes=(0, 1))

        # Find the scanner's phase from its first visit to the legs without a price
        visits = await self.scanner_visit("first visit")
        for name in members:
            self.model.mark_stale(self.key(name))
        await self.expect_stale("first visit")

        # Quote every leg so that the write falls 1,600 cycles later and 800 cycles before the next visit
        await self.wait_until(min(visits) + SWEEP - 2_400)
        quoted = cycle_now()
        await self.frame([u.quote(name, P + 10 * index, P + 100 + 10 * index) for index, name in enumerate(members)],
                         lanes=(0, 1))
        for name in members:
            leg = await self.leg_state(name)
            self.expect(leg["stale"] == 0 and leg["counted_fresh"] == 1, f"leg {name} after its quote: {leg}")
        await self.expect_stale("quoted")
        await self.wait_until(quoted + 1_600)
        for name in members:
            key = self.key(name)
            await self.env.host.write_reference(*key, u.instruments[name].reference)
            self.model.write_reference(key, u.instruments[name].reference)
        written = cycle_now()
        self.say(f"references written {written - quoted} cycles after the quotes")
        self.expect(written < min(visits) + SWEEP, "the references were written after the scanner's next visit")
        await self.expect_stale("reference write")
        for name in members:
            leg = await self.leg_state(name)
            self.expect(leg["stale"] == 0, f"leg {name} stale before the scanner's visit: {leg}")

        # The scanner's visit sets the flag and counts STALE once
        await self.scanner_visit("second visit")
        for name in members:
            self.model.mark_stale(self.key(name))
        await self.quiesce()
        await self.expect_stale("second visit")
        for name in members:
            leg = await self.leg_state(name)
            self.expect(leg["stale"] == 1 and leg["counted_fresh"] == 0, f"leg {name} after the visit: {leg}")

    async def scanner_visit(self, what):
        """Waits until every slice's STALE has moved; returns the cycle at which each was seen to move."""
        before = await self.read_stale()
        seen = [None] * 4
        start = cycle_now()
        while None in seen and cycle_now() - start < SWEEP + 4 * TICK:
            await ClockCycles(self.dut.clk, POLL_CYCLES)
            self.watchdog.progress()
            now = await self.read_stale()
            for index in range(4):
                if seen[index] is None and now[index] != before[index]:
                    seen[index] = cycle_now()
        self.say(f"{what}: STALE moved at cycles {seen}")
        assert None not in seen, f"{what}: STALE of some slice did not move within a sweep: {seen}"
        return seen


@pyuvm.test()
class StaleCorrectedLimitTest(ProtectionChecks, CountTest):
    """A corrected limit of 0 keeps the leg fresh through leg state writes; the scanner counts CORRECTED."""

    irq_low_checked = False
    bits = (49, 50, 51)

    async def scenario(self):
        self.late = []
        u = self.universe = Universe(seed=39)
        members = [f"L{index}" for index in range(len(self.bits))]
        for name in members:
            u.instrument(name, 0, 0, slice_index=0)
        u.instrument("E", 0, 1, slice_index=3)
        u.basket(0, [(name, 3, True) for name in members], "E", 9)
        await self.bring_up(u)
        host = self.env.host
        await host.write("IRQ_ENABLE", IRQ_ECC_CORRECTED | IRQ_ECC_UNCORRECTABLE)
        await self.frame([u.quote(name, P + 10 * index, P + 100 + 10 * index)
                          for index, name in enumerate(members + ["E"])], lanes=(0, 1))
        await self.quiesce()
        await self.expect_ecc("priced")

        # Rewrite each configuration unchanged with one bit of its limit flipped
        rewritten = cycle_now()
        for name, flipped in zip(members, self.bits):
            key = self.key(name)
            await self.inject(LEG_CONFIG, flipped)
            pointers = [(list_pointers(u, weight_set)[name], len(u.lists[weight_set][name])) for weight_set in (0, 1)]
            await host.write_leg_config(*key, self.model.tables.legs[key].config, pointers)
            self.model.protection.write(LEG_CONFIG, (leg_config(*key),))
            self.expect(await self.injection_used(), f"ECC_INJECT still armed after the write of {name}")
        await self.wait_until(rewritten + 10 * TICK)
        corrected = await host.read(ecc_counter(MEM_LEG_CONFIG, "CORRECTED"))
        assert corrected == 0, f"the scanner read a spoilt limit before the state writes (CORRECTED {corrected})"

        # Write the references, then the whole words as they read
        for name in members:
            key = self.key(name)
            await host.write_reference(*key, u.instruments[name].reference)
            self.model.write_reference(key, u.instruments[name].reference)
        await ClockCycles(self.dut.clk, 200)
        await self.expect_stale("reference writes")
        await self.expect_ecc("reference writes")
        for name in members:
            key = self.key(name)
            _, word = await host.table(LEG_STATE, OP_READ, key[1], key[0])
            await host.table(LEG_STATE, OP_WRITE, key[1], key[0], word & LEG_STATE_DATA | LEG_STATE_WRITE_ALL)
            self.model.write_full_state(key)
        await ClockCycles(self.dut.clk, 200)
        await self.expect_stale("full writes")
        await self.expect_ecc("full writes")
        for name in members:
            leg = await self.leg_state(name)
            self.expect(leg["stale"] == 0 and leg["counted_fresh"] == 1, f"leg {name} after the writes: {leg}")

        # The scanner corrects each limit once and writes it back, visiting the legs in index order
        slices = [self.key(name)[0] for name in members]
        await self.wait_for(lambda: host.read(ecc_counter(MEM_LEG_CONFIG, "CORRECTED")),
                            lambda value: value >= len(members), SWEEP + 4 * TICK, "CORRECTED of the configuration")
        self.model.scanner_sweep(slices)
        await self.quiesce()
        await self.expect_stale("scanner visit")
        await self.expect_ecc("scanner visit")
        for name in members:
            leg = await self.leg_state(name)
            self.expect(leg["stale"] == 0 and leg["counted_fresh"] == 1, f"leg {name} after the visit: {leg}")
