# Top-level ECC recovery tests

import pyuvm
from cocotb.triggers import ClockCycles

from bench import bit
from ecc_rams import (ALWAYS, ECC_IRQS, ECC_UNCORR_LOG, IRQ_ECC_CORRECTED, IRQ_ECC_UNCORRECTABLE, LEG_STATE_DATA_BITS,
                      LIST_ENTRY_CODE_BITS, LOG_VALID, MEM_LEG_STATE, MEM_LIST, MEM_SYMBOL, NEVER, PATROL_INTERVAL,
                      PLACE_VALID, STATUS_UNCORRECTABLE, TBL_ECC_ERROR, TBL_ERROR, EccTest, ProtectedRams,
                      arm_injection, command, find_place, injection_used, list_position, log_word, scrub_basket_data)
from env import cycle_now
from model import BasketConfig
from regs import (CTRL_SCRUB_ENABLE, CTRL_SWAP_START, CTRL_TRIGGER_ENABLE, IRQ_GAP, LEG_STATE, LIST0, OP_READ,
                  OP_WRITE, SCRUB_BASKET, STATUS_SWAP_ACTIVE, SYMBOL, counter_address)
from scenario import Universe
from scrubbing import read_scrub_counters, read_status
from steps import P, pair


def halt_universe(seed):
    """Leg L critical in basket 12 with M, against the ETF E; K shares L's channel in basket 13."""
    u = Universe(seed=seed, gap_hold=200)
    pair(u, 12, member="L", etf="E", venue=0, channel=2, etf_channel=3)
    u.instrument("K", 0, 2)
    u.instrument("M", 0, 4)
    u.basket(12, [("L", 10, True), ("M", 10, True)], "E", 20, config=BasketConfig(True, 1, NEVER, 0))
    u.basket(13, [("K", 3, True)], "E", 3, config=BasketConfig(True, NEVER, NEVER, 0))
    return u


@pyuvm.test()
class RandomStartStateTest(EccTest):
    """Random bits in every protected RAM model before reset is released; the init sweeps leave no ECC event."""

    scrubbing = True

    async def scenario(self):
        dut, host = self.dut, self.env.host
        await host.wait_init()
        rams = ProtectedRams(dut, host, self.say)
        await rams.locate()

        # Fill while reset is low, so the sweeps start from random words
        dut.rst_n.value = 0
        await ClockCycles(dut.clk, 2)
        await rams.fill()
        await ClockCycles(dut.clk, 4)
        dut.rst_n.value = 1
        host.data_cache = [None] * 6
        self.say("reset released over random RAM contents")

        u = self.universe = Universe(seed=51)
        for index in range(4):
            pair(u, index, member=f"L{index}", etf="E", buy=1, sell=NEVER, channel=index, etf_channel=5,
                 slice_index=index)
        u.instrument("X", 0, 6)
        await self.bring_up(u, scrub=True)
        await host.write(PATROL_INTERVAL, 2)
        await self.scrub_on()

        # Cross the threshold up and down on every member leg
        await self.frame([u.quote("E", P - 100, P + 50)], lanes=(0, 1))
        for step in range(5):
            for index in range(4):
                await self.frame([u.quote(f"L{index}", P + 200 + step, P + 300 + step)], lanes=(0, 1))
                await self.frame([u.quote(f"L{index}", P - 50, P + 50)], lanes=(0, 1))
        await self.frame([u.quote("X", P, P + 100)], lanes=(0, 1))
        fired = len(self.triggers())
        self.say(f"{fired} triggers while the patrols run")
        assert fired == 20, f"{fired} triggers, expected 20"
        errors = await self.expect_ecc({"irq": (ECC_IRQS, 0)}, "after traffic")

        # Delete a symbol, then let a lookup patrol pass over its place
        item = u.instruments["X"]
        await host.delete_symbol(item.slice, item.ident)
        del self.model.tables.symbols[item.ident]
        await ClockCycles(dut.clk, 2 * 2048 * 2 + 2000)
        await self.frame([u.quote("X", P + 10, P + 110)], lanes=(0, 1))
        errors += await self.expect_ecc({"irq": (ECC_IRQS, 0)}, "after the delete and a patrol pass")
        assert not errors, errors[0]
        self.ecc_final = {"irq": (ECC_IRQS, 0)}
        counts = await read_scrub_counters(host)
        self.say(f"scrub counters {counts}")
        assert counts["CORRECT"] == 0 and counts["ORDER"] == 0 and counts["PASS"] > 0, f"scrub counters {counts}"


@pyuvm.test()
class HaltLostToSymbolPlaceTest(EccTest):
    """A halt finds no match while its bucket holds the leg's own place with a two-bit error."""

    gap_irq_cleared = False

    async def scenario(self):
        u = self.universe = halt_universe(61)
        await self.bring_up(u)
        host = self.env.host
        await host.write("IRQ_ENABLE", IRQ_GAP | IRQ_ECC_UNCORRECTABLE)
        for name in ("E", "L", "K", "M"):
            await self.frame([u.quote(name, P, P + 100)], lanes=(0, 1))

        # Rewrite the leg's own place with two bits flipped
        item = u.instruments["L"]
        place = await find_place(host, item.slice, item.ident)
        entry = item.ident | (item.leg << 64) | PLACE_VALID
        await arm_injection(host, SYMBOL, 3, 40)
        status, _ = await command(host, SYMBOL, OP_WRITE, place, item.slice, entry)
        assert not status & TBL_ERROR, f"symbol write at place {place:#x}: TBL_STATUS {status:#x}"
        assert await injection_used(host), "ECC_INJECT still armed after the symbol write"
        self.say(f"place {place:#x} of leg L written with two bits flipped")

        # Lose the halt
        await self.lose("L", [u.halt("L")])
        gap = [await host.read(counter_address("track", lane, "GAP")) for lane in (0, 1)]
        assert gap == [1, 0], f"GAP counts {gap} on lanes 0 and 1, expected [1, 0]"
        channel = await host.read_channel(0, 2)
        assert channel["gap_epoch"] == 1, f"channel 0/2 after the lost halt: {channel}"
        leg = await host.read_leg_state(item.slice, item.leg)
        self.say(f"leg L after the lost halt: {leg}")
        assert leg["halted"] == 0, "the lost halt reached the leg"
        # The lookup counts the bad place once, and the symbol write may count it when it answers
        expected = {("symbol", "UNCORRECTABLE"): (1, 2),
                    "uncorrectable_log": log_word(MEM_SYMBOL, item.slice, place),
                    "irq": (IRQ_GAP | ECC_IRQS, IRQ_GAP | IRQ_ECC_UNCORRECTABLE)}
        errors = await self.expect_ecc(expected, "after the lost halt")
        assert bit(self.dut.irq) == 1, "irq low with the gap and uncorrectable interrupts enabled"

        # Repair the place, then wait out the gap's inhibit
        status, _ = await command(host, SYMBOL, OP_WRITE, place, item.slice, entry)
        status, response = await command(host, SYMBOL, OP_READ, place, item.slice)
        assert not status & TBL_ECC_ERROR and response & ((1 << 77) - 1) == entry, \
            f"place {place:#x} after the repair: status {status:#x}, word {response:#x}"
        await self.wait_gap_inhibit()

        # Hold basket 12 until L's snapshot
        await self.frame([u.quote("M", P + 500, P + 600)], lanes=(0, 1))
        assert not self.triggers(), "basket 12 fired while leg L was suspect after its lost halt"
        await self.frame([u.snapshot("L", P, P + 100)], lanes=(0, 1))
        fired = [m.basket for m in self.triggers()]
        self.say(f"after the snapshot of L: triggers {fired}")
        assert fired == [12], f"triggers {fired} after the snapshot, expected basket 12"
        assert not errors, errors[0]
        self.ecc_final = {("symbol", "UNCORRECTABLE"): (1, 3), "uncorrectable_log": expected["uncorrectable_log"]}


@pyuvm.test()
class HaltLostToLegStateTest(EccTest):
    """A halt reads its leg's state word with a two-bit error; the host rewrites it and the scrubber rebuilds."""

    scrubbing = True
    flipped = (64, 170)

    async def scenario(self):
        u = self.universe = halt_universe(62)
        await self.bring_up(u, scrub=True)
        host = self.env.host
        for name in ("E", "L", "K", "M"):
            await self.frame([u.quote(name, P, P + 100)], lanes=(0, 1))

        # Store L's state word with a data bit and a check bit flipped
        item = u.instruments["L"]
        await self.spoil_state(item, self.flipped)
        self.ecc.inhibit = True
        await self.lose("L", [u.halt("L")])
        gap = [await host.read(counter_address("track", lane, "GAP")) for lane in (0, 1)]
        assert gap == [1, 0], f"GAP counts {gap} on lanes 0 and 1, expected [1, 0]"
        expected = {("leg_state", "UNCORRECTABLE"): (1, None), "status": STATUS_UNCORRECTABLE,
                    "uncorrectable_log": log_word(MEM_LEG_STATE, item.slice, item.leg),
                    "irq": (IRQ_GAP | ECC_IRQS, IRQ_GAP | IRQ_ECC_UNCORRECTABLE)}
        errors = await self.expect_ecc(expected, "after the lost halt")

        # Try a reference write on the bad word
        status, _ = await command(host, LEG_STATE, OP_WRITE, item.leg, item.slice,
                                  ((item.reference & 0xFFFFFFFF) << 96) | (1 << 161))
        assert status & TBL_ERROR and status & TBL_ECC_ERROR, f"reference write to a bad word: {status:#x}"

        # Repair, clear and rebuild
        await self.repair_leg_state("L", [position for position in self.flipped if position < LEG_STATE_DATA_BITS])
        await self.clear_status()
        log = await host.read(ECC_UNCORR_LOG)
        assert not log & LOG_VALID, f"ECC_UNCORR_LOG {log:#x} still valid after the clear"
        assert await self.rebuilding(12), "basket 12 not rebuilding after the clear"
        await self.scrub_on()
        await self.wait_rebuilt([12, 13])
        await self.wait_gap_inhibit()

        await self.frame([u.quote("M", P + 500, P + 600)], lanes=(0, 1))
        assert not self.triggers(), "basket 12 fired while leg L was suspect after its lost halt"
        await self.frame([u.snapshot("L", P, P + 100)], lanes=(0, 1))
        fired = [m.basket for m in self.triggers()]
        self.say(f"after the snapshot of L: triggers {fired}")
        assert fired == [12], f"triggers {fired} after the snapshot, expected basket 12"
        assert not errors, errors[0]
        self.ecc_final = {("leg_state", "UNCORRECTABLE"): (1, None), "uncorrectable_log": 0}


def list_universe(seed, spare=False):
    """Basket 1 (B) holds X and Z; X is also in baskets 2 and 3; basket 0 fires on Y alone.

    With spare, basket 40 holds legs G and H and the ETF Q, none of which is priced before the test
    initializes its row.
    """
    u = Universe(seed=seed)
    for index, name in enumerate(("X", "Z", "Y", "E")):
        u.instrument(name, 0, index)
    u.basket(0, [("Y", 10, True)], "E", 10, config=BasketConfig(True, 1, NEVER, 0))
    u.basket(1, [("X", 10, True), ("Z", 10, True)], "E", 20, config=BasketConfig(True, 1, NEVER, 0))
    u.basket(2, [("X", 5, True)], "E", 5, config=BasketConfig(True, NEVER, NEVER, 0))
    u.basket(3, [("X", 7, False), ("Z", -3, False)], "E", 4, cash=5 * P, config=BasketConfig(True, NEVER, NEVER, 0))
    if spare:
        for index, name in enumerate(("G", "H", "Q")):
            u.instrument(name, 1, index)
        u.basket(40, [("G", 10, True), ("H", 10, False)], "Q", 20, cash=-7, config=BasketConfig(True, 1, NEVER, 0))
    return u


class LostListEntryBase(EccTest):
    """A two-bit error in basket 1's entry of X's list, found by a tick of X."""

    scrubbing = True
    spare = False
    seed = 71

    async def lose_entry(self):
        u = self.universe = list_universe(self.seed, self.spare)
        await self.bring_up(u, scrub=True)
        host = self.env.host
        await host.write("IRQ_ENABLE", IRQ_ECC_UNCORRECTABLE)
        for name in ("E", "X", "Z", "Y"):
            await self.frame([u.quote(name, P, P + 100)], lanes=(0, 1))

        # Rewrite the row with two bits of basket 1's entry flipped
        item = u.instruments["X"]
        self.row, entry, self.pair = list_position(u, "X", 1)
        base = LIST_ENTRY_CODE_BITS * entry
        await arm_injection(host, LIST0, base + 4, base + 9)
        await host.write_list_row(item.slice, 0, self.row, *self.pair)
        assert await injection_used(host), "ECC_INJECT still armed after the list row write"
        self.say(f"row {self.row} of X's list written with entry {entry} bad")

        # Tick X over the bad entry
        self.ecc.inhibit = True
        await self.frame([u.quote("X", P + 300, P + 400)], lanes=(0, 1))
        await self.frame([u.quote("Y", P + 200, P + 300)], lanes=(0, 1))
        assert not self.triggers(), f"triggers while ECC_STATUS was set: {[str(m) for m in self.triggers()]}"
        address = 2 * self.row + entry
        self.lost_log = log_word(MEM_LIST, item.slice, address)
        expected = {("list", "UNCORRECTABLE"): 1, "status": STATUS_UNCORRECTABLE, "uncorrectable_log": self.lost_log,
                    "irq": (ECC_IRQS, IRQ_ECC_UNCORRECTABLE)}
        errors = await self.expect_ecc(expected, "after the tick over the bad entry")
        assert not errors, errors[0]
        got, extra = await host.read_basket(1)
        want = self.model.tables.expected_basket(1)
        missing = (want["nav_bid"] - got["nav_bid"]) % (1 << 80), (want["nav_ask"] - got["nav_ask"]) % (1 << 80)
        self.say(f"basket 1 lacks {missing} of NAV bid and ask")
        assert missing == (3000, 3000), f"basket 1 lacks {missing} of its NAV, expected the tick's (3000, 3000)"

        # Repair the row and clear the status
        await host.write_list_row(item.slice, 0, self.row, *self.pair)
        await self.clear_status()
        assert await self.rebuilding(1), "basket 1 not rebuilding after the clear"

    def final_ecc(self):
        self.ecc_final = {("list", "UNCORRECTABLE"): 1, "uncorrectable_log": 0,
                          "irq": (IRQ_ECC_CORRECTED, 0)}


@pyuvm.test()
class LostListEntryRecoveryTest(LostListEntryBase):
    """Basket 1's rebuild pass is aborted by a host write, and the basket fires only once rebuilt."""

    async def scenario(self):
        await self.lose_entry()
        u, host = self.universe, self.env.host

        # Slow the scrubber so that basket 0 is rebuilt well ahead of basket 1
        await self.scrub_on(interval=6000)
        await self.wait_rebuilt([0], limit=30_000)

        # Hold a trigger of basket 0 on the stream, which keeps basket 1's pass from its check
        self.env.triggers.sink.pause = True
        await self.frame([u.quote("Y", P + 210, P + 310)], lanes=(0, 1))
        assert bit(self.dut.m_trig_tvalid) == 1, "basket 0 made no trigger to hold on the stream"
        await self.wait_status_open(1)
        word = scrub_basket_data(u.scrub_tables().baskets[0][1])
        status, _ = await command(host, SCRUB_BASKET, OP_WRITE, 1, 0, word)
        assert not status & TBL_ERROR, f"scrubber basket word write: TBL_STATUS {status:#x}"
        self.say("basket 1's scrubber word rewritten while its pass was open")
        await ClockCycles(self.dut.clk, 400)
        counts = await read_scrub_counters(host)
        assert counts["RETRY"] == 1, f"scrub counters {counts} after the spoiling write, expected one RETRY"
        await self.frame([u.quote("X", P + 310, P + 410)], lanes=(0, 1))
        assert await self.rebuilding(1), "basket 1 left rebuilding while its pass was aborted"

        # Release the stream for the retried pass
        self.env.triggers.set_pause(None)
        await self.env.host.write("SCRUB_INTERVAL", 0)
        await self.wait_rebuilt([1], limit=60_000)
        got, _ = await host.read_basket(1)
        want = self.model.tables.expected_basket(1)
        assert got == want, f"basket 1 after its rebuild: {got}, model {want}"
        self.say("basket 1 matches the model after its rebuild")
        await self.wait_rebuilt([2, 3])
        before = len(self.triggers())
        await self.frame([u.quote("Z", P + 10, P + 110)], lanes=(0, 1))
        fired = [m.basket for m in self.triggers()[before:]]
        assert fired == [1], f"triggers {fired} after basket 1 was rebuilt, expected basket 1"
        counts = await read_scrub_counters(host)
        self.say(f"scrub counters {counts}")
        assert counts["RETRY"] == 1 and counts["CORRECT"] == 0 and counts["ORDER"] == 0, f"scrub counters {counts}"
        self.final_ecc()

    async def wait_status_open(self, basket, limit=20_000):
        start = cycle_now()
        while cycle_now() - start < limit:
            number, is_open, _ = await read_status(self.env.host)
            if number == basket and is_open:
                self.say(f"pass of basket {basket} open")
                return
            self.watchdog.progress()
        raise AssertionError(f"no pass of basket {basket} seen open within {limit} cycles")


@pyuvm.test()
class ScrubOffDuringRecoveryTest(LostListEntryBase):
    """Scrubbing stops in the middle of the recovery; basket 1 waits for it, and basket 40's row is initialized."""

    spare = True
    seed = 72

    async def scenario(self):
        await self.lose_entry()
        u, host = self.universe, self.env.host
        await self.scrub_on(interval=6000)
        await self.wait_rebuilt([0], limit=30_000)
        await self.scrub_off()

        # Wait with scrubbing off
        await ClockCycles(self.dut.clk, 15_000)
        for number in (1, 2, 3, 40):
            assert await self.rebuilding(number), f"basket {number} rebuilt while scrubbing was off"
        await self.frame([u.quote("Z", P + 10, P + 110)], lanes=(0, 1))
        assert not self.triggers(), f"a rebuilding basket fired: {[str(m) for m in self.triggers()]}"

        # Initialize basket 40, whose legs have no price yet
        critical = self.model.tables.critical_count(40)
        await host.init_basket(40, u.baskets[40].cash, critical)
        self.model.initialize(40, u.baskets[40].cash, critical)
        assert not await self.rebuilding(40), "basket 40 rebuilding after its row was initialized"
        for name, bid in (("Q", P), ("H", P), ("G", P + 300)):
            await self.frame([u.quote(name, bid, bid + 100)], lanes=(2, 3))
        fired = [m.basket for m in self.triggers()]
        assert fired == [40], f"triggers {fired} after basket 40 was initialized, expected basket 40"
        assert await self.rebuilding(1), "basket 1 rebuilt while scrubbing was off"

        # Turn scrubbing on again
        await self.scrub_on()
        await self.wait_rebuilt([1, 2, 3])
        got, _ = await host.read_basket(1)
        want = self.model.tables.expected_basket(1)
        assert got == want, f"basket 1 after its rebuild: {got}, model {want}"
        await self.frame([u.quote("Z", P + 20, P + 120)], lanes=(0, 1))
        fired = [m.basket for m in self.triggers()]
        assert fired == [40, 1], f"triggers {fired} once scrubbing was on again, expected baskets 40 and 1"
        counts = await read_scrub_counters(host)
        self.say(f"scrub counters {counts}")
        assert counts["CORRECT"] == 0 and counts["ORDER"] == 0 and counts["RETRY"] == 0, f"scrub counters {counts}"
        self.final_ecc()


def swap_universe(seed):
    """X in baskets 0 to 3, Y in baskets 4 and 5, Z in all of them, against the ETF E, with shadow weights."""
    u = Universe(seed=seed)
    rng = u.rng
    for index, name in enumerate(("X", "Y", "Z", "E")):
        u.instrument(name, 0, index)
    for number in range(6):
        leg = "X" if number < 4 else "Y"
        members = [(leg, rng.randint(1, 50), True), ("Z", rng.choice([-1, 1]) * rng.randint(1, 50), False)]
        plan = u.basket(number, members, "E", rng.randint(1, 20), rng.randint(-10 ** 6, 10 ** 6),
                        BasketConfig(True, NEVER, NEVER, 0))
        plan.members1 = [(name, weight + rng.randint(1, 9), critical) for name, weight, critical in members]
        plan.cash1 = plan.cash + rng.randint(-10 ** 5, 10 ** 5)
        plan.cu1 = plan.cu + 1
    return u


@pyuvm.test()
class SwapWithLegStateErrorTest(EccTest):
    """A weight swap runs over a leg state word with a two-bit error; once it is rewritten every basket fires."""

    scrubbing = True
    cycle_budget = 600_000
    flipped = (10, 168)

    async def scenario(self):
        u = self.universe = swap_universe(81)
        await self.bring_up(u, scrub=True)
        host = self.env.host
        for name in ("E", "X", "Y", "Z"):
            await self.frame([u.quote(name, P, P + 100)], lanes=(0, 1))

        item = u.instruments["X"]
        await self.spoil_state(item, self.flipped)
        self.ecc.inhibit = True

        # Run the swap over the bad word
        await host.write("CTRL", CTRL_TRIGGER_ENABLE | CTRL_SWAP_START)
        start = cycle_now()
        while await host.read("STATUS") & STATUS_SWAP_ACTIVE and cycle_now() - start < 150_000:
            await ClockCycles(self.dut.clk, 1000)
            self.watchdog.progress()
        active = bool(await host.read("STATUS") & STATUS_SWAP_ACTIVE)
        self.say(f"swap {'still active' if active else 'done'} {cycle_now() - start} cycles after its start")
        if active:
            self.env.board.error("the swap did not end while a leg state word of four baskets was bad")
        rebuilding = [await self.rebuilding(number) for number in range(6)]
        self.say(f"rebuilding flags after the swap: {rebuilding}")
        if rebuilding[:4] != [1] * 4:
            self.env.board.error(f"baskets holding X after the swap: rebuilding {rebuilding[:4]}, expected all set")
        counts = await read_scrub_counters(host)
        self.say(f"scrub counters {counts}")
        if counts["RETRY"] < 4:
            self.env.board.error(f"RETRY {counts['RETRY']} after the swap, expected a retry for each basket of X")
        expected = {("leg_state", "UNCORRECTABLE"): (1, None), "status": STATUS_UNCORRECTABLE,
                    "uncorrectable_log": log_word(MEM_LEG_STATE, item.slice, item.leg)}
        errors = await self.expect_ecc(expected, "after the swap")

        # Repair, clear and rebuild on the new set
        await self.repair_leg_state("X", [position for position in self.flipped if position < LEG_STATE_DATA_BITS])
        await self.clear_status()
        for number, plan in u.baskets.items():
            basket = self.model.tables.baskets[number]
            basket.weight_set = 1
            basket.cash = plan.cash1
        if active:
            while await host.read("STATUS") & STATUS_SWAP_ACTIVE and cycle_now() - start < 300_000:
                await ClockCycles(self.dut.clk, 1000)
                self.watchdog.progress()
        await host.write("CTRL", CTRL_TRIGGER_ENABLE | CTRL_SCRUB_ENABLE)
        await self.wait_rebuilt(range(6))
        swaps = await host.read(counter_address("scrub", 0, "SWAP"))
        assert swaps == 1, f"SWAP counts {swaps}"
        basket_errors = await self.check_baskets(list(range(6)))
        assert not basket_errors, basket_errors[0]

        # Re-arm every side, then fire them all from the ETF
        await self.set_thresholds(range(6), NEVER, NEVER)
        await self.frame([u.quote("E", P + 10, P + 110)], lanes=(0, 1))
        await self.set_thresholds(range(6), ALWAYS, ALWAYS)
        await self.frame([u.quote("E", P + 20, P + 120)], lanes=(0, 1))
        fired = sorted((m.basket, m.side) for m in self.triggers())
        self.say(f"after the rebuilds: {len(fired)} triggers")
        assert fired == [(number, side) for number in range(6) for side in (0, 1)], f"triggers {fired}"
        await self.set_thresholds(range(6), NEVER, NEVER)
        assert not errors, errors[0]
        self.ecc_final = {("leg_state", "UNCORRECTABLE"): (1, None), "uncorrectable_log": 0}
