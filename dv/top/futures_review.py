# Steps of the futures review tests

import dataclasses

from cocotb.triggers import ClockCycles

from bench import TopTest
from ecc_rams import IRQ_ECC_CORRECTED, IRQ_ECC_UNCORRECTABLE, NEVER, ProtectionChecks, command, list_pointers
from env import cycle_now
from model import BasketConfig, Entry, LegConfig
from model import protection as words
from model.hashes import slice_hash
from regs import BASKET_INIT, LEG_CONFIG, LEG_STATE, OP_READ, OP_WRITE, TBL_ECC_ERROR, TBL_ERROR
from scenario import Instrument, Universe, DEFAULT_BAND
from scrubbing import LEG_STATE_WRITE_ALL, leg_config_word, leg_state_word
from steps import P, Steps, pair

LEG_CONFIG_BITS = 103
SLOT_VIEW = 3
SLOT_MASK_BIT = 112
SWEEP = 40_960
SWEEP_MARGIN = 4_096

# A future quotes its basis above the price its baskets see
BASIS = 2_500_000
FUTURE = P + BASIS

# First list row of a reinstalled leg, past every row the bring-up writes
ROLL_ROW = 4_000


def unpriced_basket(index):
    return 40 + index if index < 10 else 90 + index


def futures_universe(seed, unpriced=10):
    """The future U and the equity X in baskets 0 to 2 against the ETF E, and K against F in basket 3.

    W is a future that is not priced before its test writes its basis, alone in basket 60. V0, V1 and on are
    unpriced futures of baskets 40 to 49 and then 100 up. Baskets 20 to 22 and 30 to 32 hold only the ETFs G
    and H until a leg is reinstalled into them.
    """
    u = Universe(seed=seed, gap_hold=400)
    u.instrument("E", 0, 1, slice_index=2)
    u.instrument("U", 0, 0, slice_index=1)
    u.instrument("X", 0, 2, slice_index=1)
    u.instrument("F", 0, 3, slice_index=3)
    u.instrument("K", 0, 4, slice_index=3)
    u.instrument("W", 0, 6, slice_index=0)
    u.instrument("G", 0, 8, slice_index=2)
    u.instrument("H", 0, 9, slice_index=3)
    u.basket(0, [("U", 10, True), ("X", 10, True)], "E", 20, config=BasketConfig(True, 1_500, NEVER, 0))
    u.basket(1, [("U", -4, True)], "E", 4, cash=8 * P, config=BasketConfig(True, NEVER, NEVER, 0))
    u.basket(2, [("U", 7, False), ("X", -3, False)], "E", 4, cash=-3 * P, config=BasketConfig(True, NEVER, NEVER, 0))
    pair(u, 3, member="K", etf="F", buy=1, sell=NEVER)
    for index in range(unpriced):
        u.instrument(f"V{index}", 0, 10 + index, slice_index=index % 4)
        u.basket(unpriced_basket(index), [(f"V{index}", index + 1, True)], "E", 1,
                 config=BasketConfig(True, NEVER, NEVER, 0))
    u.basket(60, [("W", 10, True)], "E", 10, config=BasketConfig(True, 1, NEVER, 0))
    for number in (20, 21, 22):
        u.basket(number, [], "G", 10, cash=P, config=BasketConfig(True, 1, NEVER, 0))
    for number in (30, 31, 32):
        u.basket(number, [], "H", 10, cash=-P, config=BasketConfig(True, NEVER, 1, 0))
    return u


class FuturesTest(ProtectionChecks, TopTest, Steps):
    """Futures legs with a basis: host commands on the leg, the ECC registers and frames held open."""

    cycle_budget = 300_000
    idle_budget = 60_000
    seed = 90
    unpriced = 10
    scrub = False
    scrubbing = False

    def extend(self, universe):
        pass

    async def start(self):
        u = self.universe = futures_universe(self.seed, self.unpriced)
        self.extend(u)
        await self.bring_up(u, scrub=self.scrub)
        self.pointers = {name: [(list_pointers(u, s)[name], len(u.lists[s][name])) for s in (0, 1)]
                         for name in u.instruments}
        self.late = []
        await self.env.host.write("IRQ_ENABLE", IRQ_ECC_CORRECTED | IRQ_ECC_UNCORRECTABLE)
        self.baskets_to_check = [0, 1, 2, 3]

    def leg(self, name):
        return self.model.tables.legs[self.key(name)]

    # Opening prices
    async def open_prices(self, names=("E", "F", "X", "K")):
        u = self.universe
        prices = {"E": (P - 100, P + 50), "F": (P - 100, P + 50), "X": (P, P + 100), "K": (P - 50, P + 50),
                  "G": (P - 100, P + 50), "H": (P + 200, P + 300)}
        for name in names:
            await self.frame([u.quote(name, *prices[name])])

    async def kick(self):
        """One trigger of basket 3, which holds no future: K up past its ETF and back."""
        u = self.universe
        before = len(self.triggers())
        await self.frame([u.quote("K", P + 100, P + 200)])
        await self.frame([u.quote("K", P - 50, P + 50)])
        fired = [(m.basket, m.side) for m in self.triggers()[before:]]
        self.say(f"basket 3 kicked: triggers {fired}")
        return fired

    # Configuration
    async def write_band(self, name, band):
        leg = self.leg(name)
        config = dataclasses.replace(leg.config, band=band)
        slice_index, index = self.key(name)
        await self.env.host.write_leg_config(slice_index, index, config, self.pointers[name])
        self.model.protection.write(LEG_CONFIG, (words.leg_config(slice_index, index),))
        leg.config = config
        self.say(f"band of {name} written to {band:#x}")

    async def read_config(self, name):
        slice_index, index = self.key(name)
        status, word = await command(self.env.host, LEG_CONFIG, OP_READ, index, slice_index)
        config_word = words.leg_config(slice_index, index)
        state = self.model.protection.read(config_word)[config_word]
        expected = leg_config_word(self.leg(name).config, self.pointers[name])
        got = word & ((1 << LEG_CONFIG_BITS) - 1)
        assert not status & TBL_ERROR and bool(status & TBL_ECC_ERROR) == (state == words.UNCORRECTABLE), \
            f"configuration read of {name}: TBL_STATUS {status:#x}"
        assert got == expected, f"configuration of {name} reads {got:#x}, expected {expected:#x}"

    # Reinstalling a leg index
    def new_ident(self, slice_index):
        u = self.universe
        while True:
            ident = u.rng.getrandbits(64)
            if u.indirect[slice_hash(ident, u.hash_seed)] == slice_index:
                return ident

    async def reinstall(self, old, new, channel, members, retired):
        """Puts a new instrument at the leg index of old: symbol, full leg state, lists and configuration.

        members are (basket, weight, critical) of baskets that hold only an unpriced ETF until now, and
        retired the baskets of the old instrument, which are disabled, because their rows keep its price.
        """
        u, host, model = self.universe, self.env.host, self.model
        tables = model.tables
        item = u.instruments[old]
        key = (item.slice, item.leg)

        # Retire the old instrument's baskets
        for number in retired:
            basket = tables.baskets[number]
            basket.config = dataclasses.replace(basket.config, enable=False)
            await host.write_basket_config(number, basket.config)

        # Swap the symbol
        await host.delete_symbol(item.slice, item.ident)
        del tables.symbols[item.ident]
        ident = self.new_ident(item.slice)
        await host.insert_symbol(item.slice, ident, item.leg)
        tables.symbols[ident] = key
        u.instruments[new] = Instrument(new, ident, item.slice, item.leg, 0, channel, P, DEFAULT_BAND)
        del u.instruments[old]

        # Write the lists, the whole leg state word and the configuration
        entries = [Entry(number, weight, critical, False) for number, weight, critical in members]
        for index in range(0, len(entries), 2):
            second = entries[index + 1] if index + 1 < len(entries) else None
            await host.write_list_row(item.slice, 0, ROLL_ROW + index // 2, entries[index], second)
        word = leg_state_word(0, 0, P, has_price=False, counted_fresh=False) | LEG_STATE_WRITE_ALL
        await host.table(LEG_STATE, OP_WRITE, item.leg, item.slice, word)
        epoch = model.channels[(0, channel)].gap_epoch
        model.write_full_state(key, bid=0, ask=0, last=0, reference=P, reference_valid=True, has_price=False,
                               halted=False, rejected=False, stale=False, gap_stamp=0)
        config = LegConfig(0, channel, DEFAULT_BAND, 0, (tuple(entries), ()))
        self.pointers[new] = [(ROLL_ROW, len(entries)), (0, 0)]
        await host.write_leg_config(item.slice, item.leg, config, self.pointers[new])
        leg = tables.legs[key]
        leg.config = config
        leg.channel_epoch = epoch
        tables._index = None

        # Initialize the new baskets, whose legs hold no price yet
        for number, _, _ in members:
            count = tables.critical_count(number)
            await host.init_basket(number, tables.baskets[number].cash, count)
            model.initialize(number, tables.baskets[number].cash, count)
        self.say(f"{new} installed at leg {item.leg} of slice {item.slice}, where {old} was")

    # Slot mask
    async def slot_mask(self, number):
        _, word = await self.env.host.table(BASKET_INIT, OP_READ, number | (SLOT_VIEW << 10))
        return (word >> SLOT_MASK_BIT) & 0xFF

    # Counters
    async def wait_counter(self, address, before, limit):
        """Polls a counter until it leaves before; returns the cycles taken, or None when it did not move."""
        host = self.env.host
        start = cycle_now()
        while cycle_now() - start < limit:
            await ClockCycles(self.dut.clk, 8)
            if await host.read(address) != before:
                return cycle_now() - start
            self.watchdog.progress()
        return None

    async def check_now(self, numbers, step):
        errors = await self.check_baskets(numbers)
        assert not errors, f"{step}: {errors[0]}"

    async def final_checks(self):
        errors = self.late + await super().final_checks()
        try:
            await self.expect_ecc("end")
        except AssertionError as error:
            errors.append(str(error))
        return errors
