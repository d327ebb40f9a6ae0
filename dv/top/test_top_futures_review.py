# Top-level tests of the futures review cases

import pyuvm
from cocotb.triggers import ClockCycles

from bench import bit
from ecc_rams import ECC_STATUS, check_bit
from env import cycle_now
from futures_review import BASIS, FUTURE, SWEEP, SWEEP_MARGIN, FuturesTest
from model.protection import LEG_BASIS as MEM_LEG_BASIS
from regs import BASKET_INIT, CTRL_SCRUB_ENABLE, CTRL_TRIGGER_ENABLE, LEG_BASIS, OP_READ
from steps import P

REBUILDING_BIT = 121
REBUILD_LIMIT = 100_000


@pyuvm.test()
class EquityAtFutureIndexTest(FuturesTest):
    """R22: an equity installed where a future with a basis was, with no basis write, is exact after its first quote."""

    async def scenario(self):
        await self.start()
        u = self.universe
        await self.open_prices()

        # Price the future U in baskets 0 to 2 under two bases
        await self.write_basis("U", BASIS)
        await self.frame([u.quote("U", FUTURE, FUTURE + 100)])
        await self.frame([u.quote("U", FUTURE + 300, FUTURE + 350)])
        await self.write_basis("U", BASIS - 40)
        await self.frame([u.quote("U", FUTURE - 20, FUTURE + 60)])
        await self.quiesce()
        await self.check_now([0, 1, 2], "future with a basis")

        # Install the equity Q at U's leg index
        await self.reinstall("U", "Q", 5, [(20, 10, True), (21, -6, True), (22, 4, False)], retired=(0, 1, 2))
        basis = await self.read_basis("Q")
        assert basis == 0, f"basis {basis} at the leg index after the full leg state write"
        await self.open_prices(("G",))

        # Quote Q once; basket 20 fires only if the quote is walked at its own price
        before = len(self.triggers())
        await self.frame([u.quote("Q", P + 1_000, P + 1_100)])
        await self.quiesce()
        fired = [(m.basket, m.side) for m in self.triggers()[before:]]
        self.say(f"first quote of Q: triggers {fired}")
        assert fired == [(20, 0)], f"triggers {fired} after the first quote of Q, expected a buy of basket 20"
        state = await self.env.host.read_leg_state(*self.key("Q"))
        assert (state["bid"], state["ask"]) == (P + 1_000, P + 1_100), f"leg state of Q reads {state}"
        await self.check_now([20, 21, 22], "equity at the future's index")
        self.baskets_to_check = [3, 20, 21, 22]


@pyuvm.test()
class FutureReinstalledTest(FuturesTest):
    """R22: a future brought up at a used leg index takes its basis by a basis write and is exact when ticked."""

    seed = 91

    async def scenario(self):
        await self.start()
        u = self.universe
        await self.open_prices()
        await self.write_basis("U", BASIS)
        await self.frame([u.quote("U", FUTURE, FUTURE + 100)])
        await self.quiesce()

        # Bring up the future T where U was, then write its basis before any price
        await self.reinstall("U", "T", 7, [(30, 10, True), (31, -3, True), (32, 5, False)], retired=(0, 1, 2))
        assert await self.read_basis("T") == 0, "basis not 0 after the full leg state write"
        await self.open_prices(("H",))
        discount = -BASIS // 5
        await self.write_basis("T", discount)
        assert await self.read_basis("T") == discount, "basis of T not kept"

        # Tick it, move the basis with a price held, tick again
        await self.frame([u.quote("T", P + discount + 100, P + discount + 180)])
        await self.frame([u.quote("T", P + discount + 150, P + discount + 200)])
        await self.write_basis("T", discount + 1_234)
        await self.frame([u.quote("T", P + discount + 90, P + discount + 120)])
        await self.quiesce()
        await self.check_now([30, 31, 32], "future reinstalled")
        self.baskets_to_check = [3, 30, 31, 32]


class BasisWalkUnderSlotTest(FuturesTest):
    """R24: a basis walk re-arms basket 0 while a held frame's slot is in its mask, and the frame then ends."""

    kill = False

    async def scenario(self):
        await self.start()
        u = self.universe
        await self.open_prices()
        await self.write_basis("U", BASIS)
        await self.frame([u.quote("U", FUTURE, FUTURE + 100)])

        # Fire basket 0 from a committed frame
        await self.frame([u.quote("X", P + 300, P + 350)])
        fired = [m for m in self.triggers() if m.basket == 0]
        assert len(fired) == 1, f"{len(fired)} triggers of basket 0 from the first frame"

        # Hold a frame that lowers the spread but keeps the condition, and lower it past the threshold by a basis
        # write while the frame's slot is in the mask
        async def during():
            mask = 0
            for _ in range(40):
                mask = await self.slot_mask(0)
                if mask:
                    break
            assert mask, "the held frame's update never reached basket 0"
            await self.write_basis("U", BASIS + 40)
            await ClockCycles(self.dut.clk, 100)
            after = await self.slot_mask(0)
            self.say(f"slot mask of basket 0 {mask:#04x} before the basis walk, {after:#04x} after it")
            assert after & mask == mask, "the held frame's slot left basket 0 before its verdict"

        # Send heartbeats after the quote, so the frame is still open when the quote's beat has been taken
        item = u.instruments["X"]
        records = [u.quote("X", P + 280, P + 330)] + [u.heartbeat(item.venue, item.channel) for _ in range(3)]
        await self.held_frame(0, records, during, faults=self.killed() if self.kill else None)
        if self.kill:
            u.rewind(records)
        await self.quiesce()

        # Tick X once more with the condition met
        price = P + 290 if self.kill else P + 330
        await self.frame([u.quote("X", price, price + 50)])
        await self.quiesce()
        fired = [m for m in self.triggers() if m.basket == 0]
        wanted = 1 if self.kill else 2
        self.say(f"basket 0 fired {len(fired)} times")
        assert len(fired) == wanted, f"basket 0 fired {len(fired)} times, expected {wanted}"
        await self.check_now([0, 1, 2], "after the held frame")


@pyuvm.test()
class BasisWalkUnderKilledSlotTest(BasisWalkUnderSlotTest):
    seed = 94
    kill = True


@pyuvm.test()
class BasisWalkUnderCommittedSlotTest(BasisWalkUnderSlotTest):
    seed = 95


@pyuvm.test()
class BadBasisWithoutPriceTest(FuturesTest):
    """R25: a basis write over a two-bit error on a leg without a price is counted and logged, and nothing stops."""

    seed = 96

    async def scenario(self):
        await self.start()
        u = self.universe
        await self.open_prices()
        assert await self.kick() == [(3, 0)], "basket 3 did not fire before the error"

        # Store W's basis with two flipped bits, then write it again
        await self.write_basis("W", BASIS)
        await self.inject(LEG_BASIS, 3, 20)
        await self.write_basis("W", BASIS + 1)
        assert await self.injection_used(), "ECC_INJECT still armed after the basis write"
        await self.write_basis("W", BASIS + 2)

        # A scanner visit to W in between would also have set ECC_STATUS
        await self.expect_ecc("basis written over a bad one, no price")
        assert await self.read_basis("W") == BASIS + 2, "new basis of W not kept"

        # Fire basket 3, then price W
        assert await self.kick() == [(3, 0)], "basket 3 did not fire after the error"
        before = len(self.triggers())
        await self.frame([u.quote("W", FUTURE + 100, FUTURE + 200)])
        await self.quiesce()
        fired = [(m.basket, m.side) for m in self.triggers()[before:]]
        assert fired == [(60, 0)], f"first price of W made triggers {fired}, expected a buy of basket 60"
        await self.expect_ecc("after traffic")
        self.baskets_to_check = [0, 1, 2, 3, 60]


@pyuvm.test()
class BadBasisWithPriceTest(FuturesTest):
    """R25: the same on a priced leg sets ECC_STATUS; after the clear the baskets rebuild and fire again."""

    seed = 97
    scrub = True
    scrubbing = True
    cycle_budget = 400_000

    async def scenario(self):
        await self.start()
        u, host = self.universe, self.env.host
        await self.open_prices()
        await self.write_basis("W", BASIS)
        await self.frame([u.quote("W", FUTURE + 100, FUTURE + 200)])
        assert [m.basket for m in self.triggers()] == [60], "basket 60 did not fire on the first price of W"
        assert await self.kick() == [(3, 0)], "basket 3 did not fire before the error"

        # Store W's basis with two flipped bits, then write it again
        await self.inject(LEG_BASIS, 3, 20)
        await self.write_basis("W", BASIS + 50)
        assert await self.injection_used(), "ECC_INJECT still armed after the basis write"
        await self.write_basis("W", BASIS + 60)
        await self.expect_ecc("basis written over a bad one, priced")
        assert await self.read_basis("W") == BASIS + 60, "new basis of W not kept"

        # Check the inhibit
        before = len(self.triggers())
        await self.frame([u.quote("K", P + 100, P + 200)])
        await self.frame([u.quote("K", P - 50, P + 50)])
        assert len(self.triggers()) == before, "a trigger left while ECC_STATUS was set"
        await self.expect_blocked("inhibit")

        # Clear the status and let the scrubber rebuild the baskets
        await host.write(ECC_STATUS, 1)
        assert self.model.clear_ecc_status(), "the model had no status to clear"
        await self.expect_ecc("status cleared")
        await host.write("CTRL", CTRL_TRIGGER_ENABLE | CTRL_SCRUB_ENABLE)
        waiting = {0, 1, 2, 3, 60}
        start = cycle_now()
        while waiting:
            assert cycle_now() - start < REBUILD_LIMIT, f"baskets {sorted(waiting)} still rebuilding"
            for number in sorted(waiting):
                _, word = await host.table(BASKET_INIT, OP_READ, number | (3 << 10))
                if not word >> REBUILDING_BIT & 1:
                    self.model.rebuilt(number)
                    waiting.discard(number)
            await ClockCycles(self.dut.clk, 64)
            self.watchdog.progress()
        await host.write("CTRL", CTRL_TRIGGER_ENABLE)
        self.say(f"baskets rebuilt after {cycle_now() - start} cycles")
        await self.quiesce()
        await self.check_now([0, 1, 2, 3, 60], "rebuilt")

        # Fire both baskets again
        assert await self.kick() == [(3, 0)], "basket 3 did not fire after the rebuild"
        before = len(self.triggers())
        await self.frame([u.quote("W", FUTURE + 200, FUTURE + 260)])
        await self.quiesce()
        fired = [(m.basket, m.side) for m in self.triggers()[before:]]
        assert fired == [(60, 0)], f"W's tick after the rebuild made triggers {fired}, expected a buy of basket 60"
        self.baskets_to_check = [0, 1, 2, 3, 60]


@pyuvm.test()
class BasisCodeWordTest(FuturesTest):
    """The basis memory: one flipped data bit and one flipped check bit corrected, then a two-bit error."""

    seed = 98

    async def scenario(self):
        await self.start()
        u, host = self.universe, self.env.host
        await self.open_prices()
        await self.write_basis("U", BASIS)
        await self.frame([u.quote("U", FUTURE, FUTURE + 100)])

        # Correct one flipped bit, each read by a quote of U
        for step, bit, value in (("data bit", 9, BASIS + 10), ("check bit", check_bit(MEM_LEG_BASIS), BASIS + 25)):
            await self.inject(LEG_BASIS, bit)
            await self.write_basis("U", value)
            assert await self.injection_used(), "ECC_INJECT still armed after the basis write"
            await self.frame([u.quote("U", FUTURE + 200, FUTURE + 300)])

            # The scanner can also meet the word before the next write repairs it
            self.model.counters.maybe(("ecc", MEM_LEG_BASIS, "CORRECTED"))
            await self.quiesce()
            await self.expect_ecc(f"{step} corrected")
            await self.check_now([0, 1, 2], f"{step} corrected")
            await self.frame([u.quote("U", FUTURE, FUTURE + 100)])

        # Lose a record to two flipped bits
        await self.inject(LEG_BASIS, 3, 20)
        await self.write_basis("U", BASIS)
        await self.frame([u.quote("U", FUTURE + 500, FUTURE + 600)], settle=600)
        await self.quiesce()
        self.model.counters.maybe(("ecc", MEM_LEG_BASIS, "UNCORRECTABLE"), 4)
        await self.expect_ecc("record lost")
        channel = await host.read_channel(0, u.instruments["U"].channel)
        assert channel["gap_epoch"] == 1, f"channel of U after the lost record: {channel}"
        await self.read_basis("U")

        # Check the inhibit
        before = len(self.triggers())
        await self.frame([u.quote("K", P + 100, P + 200)])
        assert len(self.triggers()) == before, "a trigger left while ECC_STATUS was set"
        await self.expect_blocked("inhibit")
        await self.quiesce()

        # Rewrite the basis and wait a sweep, because the scanner skips U, and so withholds the status walk of its
        # suspect state, while the word is bad
        await self.write_basis("U", BASIS)
        await self.read_basis("U")
        self.say(f"waiting {SWEEP + SWEEP_MARGIN} cycles for the scanner to visit U")
        end = cycle_now() + SWEEP + SWEEP_MARGIN
        while cycle_now() < end:
            await ClockCycles(self.dut.clk, 2_000)
            self.watchdog.progress()
        await self.expect_ecc("basis rewritten")
