# Top-level tests, basis writes racing configuration writes, scans and first prices

import pyuvm
from cocotb.triggers import ClockCycles, RisingEdge

from bankmon import BankMonitor
from basis import TABLE_DELAY, TableCommandMonitor
from bench import bit
from ecc_rams import ECC_CORR_LOG, IRQ_ECC_CORRECTED, command, ecc_counter
from env import cycle_now
from futures_review import BASIS, FUTURE, SWEEP, SWEEP_MARGIN, FuturesTest, unpriced_basket
from model.protection import (LEG_BASIS as MEM_LEG_BASIS, LEG_CONFIG as MEM_LEG_CONFIG, decode_log, leg_basis,
    leg_config, leg_state)
from regs import LEG_BASIS, LEG_CONFIG, OP_WRITE, REGISTERS, TBL_ECC_ERROR, TBL_ERROR
from steps import P

VISIT_MARGIN = 16


@pyuvm.test()
class BasisMeetsConfigurationTest(FuturesTest):
    """R23: basis and configuration writes of one leg in both orders, also with a scanner write-back between them."""

    seed = 92
    cycle_budget = 400_000

    async def scenario(self):
        await self.start()
        u = self.universe
        await self.open_prices()
        await self.write_basis("U", BASIS)
        await self.frame([u.quote("U", FUTURE, FUTURE + 100)])

        # Write the basis, then the configuration, and the reverse
        await self.write_basis("U", BASIS + 70)
        await self.write_band("U", 0x7FFF_0000)
        await self.read_basis("U")
        await self.read_config("U")
        await self.write_band("U", 0x7FFE_0000)
        await self.write_basis("U", BASIS - 30)
        await self.read_basis("U")
        await self.read_config("U")
        await self.frame([u.quote("U", FUTURE + 10, FUTURE + 90)])
        await self.quiesce()
        await self.check_now([0, 1, 2], "back-to-back writes")

        # Let the scanner write the row back between the two writes, with the error in either word
        slice_index, _ = self.key("U")
        cases = ((MEM_LEG_BASIS, LEG_BASIS, BASIS + 5, 0x7FFD_0000),
                 (MEM_LEG_CONFIG, LEG_CONFIG, BASIS + 15, 0x7FFC_0000))
        for memory, table, basis, band in cases:
            counter = ecc_counter(memory, "CORRECTED")
            before = await self.env.host.read(counter)
            await self.inject(table, 9)
            if table == LEG_BASIS:
                await self.write_basis("U", basis)
            else:
                await self.write_band("U", band)
            assert await self.injection_used(), "ECC_INJECT still armed after the write"
            cycles = await self.wait_counter(counter, before, SWEEP + SWEEP_MARGIN)
            assert cycles is not None, f"no scanner visit corrected the word within {SWEEP + SWEEP_MARGIN} cycles"
            self.say(f"scanner corrected the flipped word after {cycles} cycles")
            self.model.scanner_sweep(slices=[slice_index])

            # The second write can still reach the row before the write-back, which is then dropped, so the flip
            # stays for the reads below and the next scanner visit
            self.model.counters.maybe(("ecc", memory, "CORRECTED"), 3)
            if table == LEG_BASIS:
                await self.write_band("U", band)
            else:
                await self.write_basis("U", basis)
            await self.read_basis("U")
            await self.read_config("U")
            await self.expect_ecc(f"write-back between the writes, error in memory {memory}")
        await self.frame([u.quote("U", FUTURE - 40, FUTURE + 40)])
        await self.quiesce()
        await self.check_now([0, 1, 2], "after the write-backs")


@pyuvm.test()
class ScannerWriteBackRaceTest(FuturesTest):
    """R23: basis writes aimed at the scanner's visits of legs whose configuration row holds a flipped bit, first in
    the basis and then in the configuration, each write a cycle later than the last. Every write must stand."""

    seed = 101
    offsets = range(-16, 8)
    spacing = 5
    cycle_budget = 600_000

    def extend(self, universe):
        for index in range(2 * self.spacing * len(self.offsets) + 1):
            universe.instrument(f"R{index}", 0, 60, slice_index=0)

    async def wait_irq(self, limit):
        start = cycle_now()
        while not bit(self.dut.irq):
            assert cycle_now() - start < limit, f"no scanner correction within {limit} cycles"
            await RisingEdge(self.dut.clk)
            if cycle_now() % 1024 == 0:
                self.watchdog.progress()
        return cycle_now()

    def scanner_visit(self, name):
        protection = self.model.protection
        words = (leg_state(*self.key(name)), leg_config(*self.key(name)), leg_basis(*self.key(name)))
        protection.read(*words)
        for word in words:
            protection.repair(word)

    async def scenario(self):
        await self.start()
        host = self.env.host
        count = len(self.offsets)
        raced = [f"R{self.spacing * (index + 1)}" for index in range(2 * count)]
        commands = TableCommandMonitor(self.dut)
        commands.start()

        # Find the scanner's phase from a flipped bit in R0's basis
        await self.inject(LEG_BASIS, 9)
        await self.write_basis("R0", 1_000)
        seen = await self.wait_irq(SWEEP + SWEEP_MARGIN)
        self.scanner_visit("R0")
        await host.write("IRQ_STATUS", IRQ_ECC_CORRECTED)
        self.model.protection.irq_corrected = False

        # Flip a bit in every raced row once the scanner has passed it, and in R0's basis again
        passed = seen + 16 * (self.spacing * len(raced) + 4)
        await ClockCycles(self.dut.clk, max(1, passed - cycle_now()))
        for index, name in enumerate(raced):
            if index < count:
                await self.inject(LEG_BASIS, 9)
                await self.write_basis(name, 2_000 + index)
            else:
                await self.inject(LEG_CONFIG, 9)
                await self.write_band(name, 0x7FF0_0000 + index)
        await self.inject(LEG_BASIS, 9)
        await self.write_basis("R0", 1_001)
        assert cycle_now() < seen + SWEEP - 1_000, "the flips were not in place before the next sweep"
        visit = await self.wait_irq(SWEEP + SWEEP_MARGIN)
        self.scanner_visit("R0")
        self.say(f"MEASURED scanner visits of R0 {visit - seen} cycles apart")

        # Race a basis write against the scanner's visit of each raced leg, and count the corrections of its row
        counters = [ecc_counter(MEM_LEG_BASIS, "CORRECTED"), ecc_counter(MEM_LEG_CONFIG, "CORRECTED")]
        totals = [await host.read(address) for address in counters]
        lead = 5
        results = ([], [])
        for index, name in enumerate(raced):
            kind = int(index >= count)
            offset = self.offsets[index % count]
            slice_index, leg = self.key(name)
            value = -3_000 - index
            await host.write(REGISTERS["TBL_DATA0"], value & 0xFFFFFFFF)
            host.data_cache[0] = value & 0xFFFFFFFF
            expected_visit = visit + 16 * self.spacing * (index + 1)
            wait = expected_visit + offset - lead - cycle_now()
            assert wait >= 0, f"{name}: the write for offset {offset} is {-wait} cycles late"
            if wait:
                await ClockCycles(self.dut.clk, wait)
            called = cycle_now()
            issued = len(commands.edges)
            status, _ = await command(host, LEG_BASIS, OP_WRITE, leg, slice_index, value & 0xFFFFFFFF)
            outcome = self.model.write_basis((slice_index, leg), value)
            assert not status & (TBL_ERROR | TBL_ECC_ERROR) and not outcome.error, \
                f"basis write of {name}: TBL_STATUS {status:#x}"
            arrival = commands.edges[issued] + TABLE_DELAY
            lead = arrival - called

            # Read the counter once the visit has certainly been counted
            await ClockCycles(self.dut.clk, max(1, expected_visit + VISIT_MARGIN - cycle_now()))
            now = await host.read(counters[kind])
            results[kind].append((arrival - expected_visit, now - totals[kind]))
            totals[kind] = now
        commands.stop()
        for kind, word in enumerate(("basis", "configuration")):
            self.say(f"MEASURED flipped {word}: (arrival after the expected visit, corrections) {results[kind]}")
        assert all(corrections in (1, 2) for kind in (0, 1) for _, corrections in results[kind]), \
            f"corrections per write {results}"
        first = [at for at, corrections in results[1] if corrections == 2]
        self.say(f"MEASURED writes ahead of the scanner's read: arrivals {first}")
        assert first and len(first) < count, "the writes did not straddle the scanner's visits"

        # Let a full sweep repair what the writes kept, then take the counts the ranges above allow
        self.say(f"waiting {SWEEP + SWEEP_MARGIN} cycles for the scanner to sweep again")
        end = cycle_now() + SWEEP + SWEEP_MARGIN
        while cycle_now() < end:
            await ClockCycles(self.dut.clk, 2_000)
            self.watchdog.progress()
        model = self.model.counters
        for memory, address in zip((MEM_LEG_BASIS, MEM_LEG_CONFIG), counters):
            key = ("ecc", memory, "CORRECTED")
            got = await host.read(address)
            low = model.low[key]
            assert low <= got <= low + 2 * count, f"CORRECTED of memory {memory}: {got}, expected {low} to {low + 2 * count}"
            model.low[key] = model.high[key] = got
        for name in raced:
            for word in (leg_config(*self.key(name)), leg_basis(*self.key(name))):
                self.model.protection.repair(word)
        log = await host.read(ECC_CORR_LOG)
        fields = decode_log(log)
        addresses = {self.key(name)[1] for name in raced}
        assert fields["memory"] in (MEM_LEG_BASIS, MEM_LEG_CONFIG) and fields["address"] in addresses, \
            f"ECC_CORR_LOG {fields} names no raced row"
        self.model.protection.corrected_log = log

        # Read every raced leg back
        for name in raced:
            await self.read_basis(name)
            await self.read_config(name)
        await self.expect_ecc("after the races")
        self.say(f"{len(raced)} raced rows read back")


@pyuvm.test()
class FirstPriceBehindBasisTest(FuturesTest):
    """R23: the first price of a future sent so that it meets its basis write in the leg pipeline."""

    seed = 93
    delays = range(1, 31, 3)
    both_orders = False

    async def scenario(self):
        await self.start()
        u, host = self.universe, self.env.host
        await self.open_prices()
        updates = BankMonitor(self.dut)
        updates.start()
        record_first = []

        # Start the frame, then the basis write a few cycles later, one leg for each delay
        for index, delay in enumerate(self.delays):
            name = f"V{index}"
            slice_index, leg = self.key(name)
            basis = 250_000 * (index - 3)
            await host.write(REGISTERS["TBL_DATA0"], basis & 0xFFFFFFFF)
            host.data_cache[0] = basis & 0xFFFFFFFF
            for chunk in range(1, 6):
                if host.data_cache[chunk] != 0:
                    await host.write(REGISTERS["TBL_DATA0"] + 4 * chunk, 0)
                    host.data_cache[chunk] = 0
            price = P + 10 * index + basis
            item = self.item(0, u.frame(0, [u.quote(name, price, price + 100)]))
            tasks = await self.send([item], wait=False)
            await ClockCycles(self.dut.clk, delay)
            issued = cycle_now()
            status, _ = await command(host, LEG_BASIS, OP_WRITE, leg, slice_index, basis & 0xFFFFFFFF)
            outcome = self.model.write_basis((slice_index, leg), basis)
            assert not status & (TBL_ERROR | TBL_ECC_ERROR) and not outcome.error, \
                f"basis write of {name}: TBL_STATUS {status:#x}"
            for task in tasks:
                await task
            await ClockCycles(self.dut.clk, self.settle_cycles)

            # A basis walk of the leg shows that its record went ahead of the write
            number = unpriced_basket(index)
            walked = [update for update in updates.of_kind("basis") if update[3] == number]
            record_first.append(bool(walked))
            self.say(f"MEASURED {name}: basis command written {issued - item.start_cycle} cycles after the frame's "
                     f"first beat, {'record' if walked else 'basis write'} first")
        updates.stop()
        ahead = [delay for delay, first in zip(self.delays, record_first) if not first]
        self.say(f"MEASURED basis write ahead of the first price for delays {ahead}")
        if self.both_orders:
            assert ahead and len(ahead) < len(self.delays), \
                f"the delays {list(self.delays)} did not bring the record both behind and ahead of the write"
        await self.quiesce()
        numbers = [unpriced_basket(index) for index in range(len(self.delays))]
        await self.check_now(numbers, "first prices behind basis writes")
        self.baskets_to_check = [3] + numbers


@pyuvm.test()
class FirstPriceEveryCycleTest(FirstPriceBehindBasisTest):
    """R23: the same with the write one cycle later on each leg, across the point where the record overtakes it."""

    seed = 99
    unpriced = 40
    delays = range(0, 40)
    both_orders = True
