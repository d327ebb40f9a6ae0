# Top-level ECC stress tests

import random

import pyuvm
from cocotb.triggers import ClockCycles

from ecc_rams import (LIST_ENTRY_CODE_BITS, LOG_VALID, MEM_SCRUB_BASKET, MEM_SCRUB_LIST, PATROL_INTERVAL,
                      PLACE_VALID, STATUS_UNCORRECTABLE, TBL_ERROR, EccTest, arm_injection, command, describe_log,
                      find_place, injection_used, list_pointers, log_word, read_ecc, scrub_basket_data,
                      scrub_entry_data)
from env import cycle_now, line_rate_pause
from model.protection import CODE_WIDTH
from regs import (CTRL_SCRUB_ENABLE, CTRL_SWAP_START, CTRL_TRIGGER_ENABLE, LEG_CONFIG, LEG_STATE, LIST0, LIST1,
                  OP_WRITE, SCRUB_BASKET, SCRUB_LIST0, SCRUB_LIST1, STATUS_SWAP_ACTIVE, SYMBOL, counter_address)
from steps import P
from traffic import RandomTraffic

QUIET = ("Q0", "Q1", "Q2")
QUIET_WEIGHT = 3


class EccStressTest(EccTest):
    """Line-rate random traffic with kills while single and double errors are injected in several memories."""

    exact = False
    scrubbing = True
    cycle_budget = 700_000
    seed = 1
    events = 60

    def build(self):
        traffic = RandomTraffic(self, self.seed, shadow=True, baskets=16)
        u = self.universe = traffic.universe

        # Add legs that no random record touches, for the leg state and configuration errors
        for index, name in enumerate(QUIET):
            u.instrument(name, index % 2, 5)
            traffic.price[name] = P
        for number in sorted(u.baskets)[:6]:
            plan = u.baskets[number]
            for name in QUIET:
                plan.members.append((name, QUIET_WEIGHT, False))
                plan.members1.append((name, QUIET_WEIGHT + 1, False))
            plan.cash -= len(QUIET) * QUIET_WEIGHT * P
            plan.cash1 -= len(QUIET) * (QUIET_WEIGHT + 1) * P
        return traffic

    def burst(self, traffic, events):
        """Frames back to back on both copies of a venue, one copy of some frames broken."""
        u, rng = self.universe, traffic.rng
        items = []
        for _ in range(events):
            venue = rng.randrange(2)
            records = [traffic._record(venue) for _ in range(rng.choice([1, 1, 2]))]
            faulty = rng.randrange(2)
            for lane in (2 * venue, 2 * venue + 1):
                faults = traffic._faults() if lane % 2 == faulty else None
                items.append(self.item(lane, u.frame(lane, records, faults), idle_after=None))
        return items

    async def inject(self, label, table, bits, write):
        host = self.env.host
        await arm_injection(host, table, *bits)
        await write()
        assert await injection_used(host), f"ECC_INJECT still armed after the write of {label}"
        self.say(f"{'double' if len(bits) == 2 else 'single'} error injected in {label}, bits {bits}")

    def row_of(self, name, weight_set):
        entries = self.universe.lists[weight_set][name]
        first = list_pointers(self.universe, weight_set)[name]
        return first, entries[:2]

    async def rewrite_row(self, name, weight_set):
        item = self.universe.instruments[name]
        first, pair = self.row_of(name, weight_set)
        await self.env.host.write_list_row(item.slice, weight_set, first, *pair)

    async def rewrite_place(self, name, place):
        item = self.universe.instruments[name]
        entry = item.ident | (item.leg << 64) | PLACE_VALID
        status, _ = await command(self.env.host, SYMBOL, OP_WRITE, place, item.slice, entry)
        assert not status & TBL_ERROR, f"symbol write of {name}: TBL_STATUS {status:#x}"

    async def rewrite_scrub_entry(self, weight_set, index):
        entry = self.scrub.lists[weight_set][index]
        word = scrub_entry_data(entry)
        table = SCRUB_LIST1 if weight_set else SCRUB_LIST0
        status, _ = await command(self.env.host, table, OP_WRITE, index, 0, word)
        assert not status & TBL_ERROR, f"scrubber entry {index} of set {weight_set}: TBL_STATUS {status:#x}"

    async def rewrite_scrub_basket(self, weight_set, number):
        word = scrub_basket_data(self.scrub.baskets[weight_set][number])
        status, _ = await command(self.env.host, SCRUB_BASKET, OP_WRITE, number | (weight_set << 10), 0, word)
        assert not status & TBL_ERROR, f"scrubber word of basket {number}: TBL_STATUS {status:#x}"

    async def rewrite_config(self, name):
        u = self.universe
        item = u.instruments[name]
        config = self.model.tables.legs[(item.slice, item.leg)].config
        pointers = tuple((list_pointers(u, weight_set)[name], len(u.lists[weight_set][name])) for weight_set in (0, 1))
        await self.env.host.write_leg_config(item.slice, item.leg, config, pointers)

    async def drained(self, label):
        """Compares every basket and every counter with the model at a drained point."""
        await self.quiesce()
        host = self.env.host
        overflow = [await host.read(counter_address("parse", lane, "KILL_OVERFLOW")) for lane in range(4)]
        assert overflow == [0] * 4, f"{label}: frames killed for overflow {overflow}, which the model does not predict"
        errors = await self.check_baskets()
        messages = self.env.board.messages
        errors += await self.check_counters([sum(1 for m in messages if m.kind == kind) for kind in range(3)])
        assert not errors, f"{label}: {errors[0]}"
        values = await read_ecc(host)
        drops = [values[("drop", slice_index)] for slice_index in range(4)]
        assert drops == [0] * 4, f"{label}: ECC_DROP {drops}"
        self.say(f"{label}: every basket and counter matches the model")
        return values

    async def wait_found(self, memories, event, limit=60_000):
        """Waits until every named memory has counted event at least once."""
        start = cycle_now()
        while True:
            values = await read_ecc(self.env.host)
            missing = [name for name in memories if values[(name, event)] == 0]
            if not missing:
                break
            assert cycle_now() - start < limit, f"no {event} count in {missing} within {limit} cycles"
            await ClockCycles(self.dut.clk, 2000)
            self.watchdog.progress()
        self.say(f"{event} counted in {', '.join(memories)} within {cycle_now() - start} cycles")

    async def scenario(self):
        traffic = self.build()
        u = self.universe
        host = self.env.host
        rng = random.Random(self.seed * 7919)
        await self.bring_up(u, scrub=True)
        self.scrub = u.scrub_tables()
        await host.write(PATROL_INTERVAL, 1)
        await host.write("CTRL", CTRL_TRIGGER_ENABLE | CTRL_SCRUB_ENABLE)
        await traffic.open()
        for name in QUIET:
            item = u.instruments[name]
            await self.frame([u.quote(name, P, P + 100)], lanes=(2 * item.venue, 2 * item.venue + 1))
        await self.drained("after the open")
        for lane in range(4):
            self.env.lanes[lane].driver.source.set_pause_generator(line_rate_pause())

        # Pick the words to break
        ticking = [name for name in traffic.legs[0] + traffic.legs[1] if u.lists[0][name] and u.lists[1][name]]
        listed, lost, placed = rng.sample(ticking, 3)
        place = await find_place(host, u.instruments[placed].slice, u.instruments[placed].ident)
        quiet_place = await find_place(host, u.instruments["Q2"].slice, u.instruments["Q2"].ident)
        numbers = sorted(u.baskets)
        entry_basket = rng.choice(numbers[:-1])
        entry = self.scrub.baskets[0][entry_basket].first
        word_basket = rng.choice(numbers)

        # Inject single errors under traffic, then a double error in a walked list entry
        self.say(f"round 1: {self.events} events at line rate")
        tasks = await self.send(self.burst(traffic, self.events), wait=False)
        await self.inject(f"the first row of {listed}'s list", LIST0, (rng.randrange(2 * LIST_ENTRY_CODE_BITS),),
                          lambda: self.rewrite_row(listed, 0))
        await self.inject(f"the place of {placed}", SYMBOL, (rng.randrange(85),),
                          lambda: self.rewrite_place(placed, place))
        await self.inject(f"scrubber entry {entry}", SCRUB_LIST0, (rng.randrange(CODE_WIDTH[MEM_SCRUB_LIST]),),
                          lambda: self.rewrite_scrub_entry(0, entry))
        await self.inject(f"the scrubber word of basket {word_basket}", SCRUB_BASKET,
                          (rng.randrange(CODE_WIDTH[MEM_SCRUB_BASKET]),),
                          lambda: self.rewrite_scrub_basket(0, word_basket))
        item = u.instruments["Q0"]
        await self.inject("the state word of Q0", LEG_STATE, (rng.randrange(175),),
                          lambda: host.write_reference(item.slice, item.leg, item.reference))
        await self.inject("the configuration of Q1", LEG_CONFIG, (rng.randrange(111),),
                          lambda: self.rewrite_config("Q1"))
        await self.inject("the place of Q2", SYMBOL, (5, 60), lambda: self.rewrite_place("Q2", quiet_place))
        for task in tasks:
            await task
        self.ecc.inhibit = True
        await self.inject(f"the first row of {lost}'s list", LIST0, (7, 30), lambda: self.rewrite_row(lost, 0))
        mid = traffic.price[lost] + rng.randint(1, 300)
        traffic.price[lost] = mid
        item = u.instruments[lost]
        await self.frame([u.quote(lost, mid, mid + 50)], lanes=(2 * item.venue, 2 * item.venue + 1))
        await self.quiesce()
        await self.wait_found(["list", "symbol", "scrub_list", "scrub_basket", "leg_state", "leg_config"],
                              "CORRECTED")
        values = await read_ecc(host)
        assert values["status"] == STATUS_UNCORRECTABLE, f"ECC_STATUS {values['status']:#x} after the lost entry"
        log = values["corrected_log"]
        assert log & LOG_VALID and (log >> 20) & 7 < 6, f"ECC_CORR_LOG {describe_log(log)} ({log:#x})"
        self.say(f"last correction logged: {describe_log(log)}")
        assert values[("list", "UNCORRECTABLE")] >= 1 and values[("symbol", "UNCORRECTABLE")] >= 1, \
            f"uncorrectable counts {values}"
        assert values[("leg_state", "UNCORRECTABLE")] == 0 and values[("leg_config", "UNCORRECTABLE")] == 0

        # Repair, clear and rebuild
        await self.rewrite_row(lost, 0)
        await self.rewrite_place("Q2", quiet_place)
        await self.clear_status()
        await self.wait_rebuilt(numbers)
        await self.drained("after the rebuild of round 1")

        # Start a swap in the middle of a burst, over errors in set 1
        self.say(f"round 2: {self.events} events at line rate with a swap")
        last = numbers[-1]
        bad_entry = self.scrub.baskets[1][last].first
        tasks = await self.send(self.burst(traffic, self.events), wait=False)
        await ClockCycles(self.dut.clk, 300)
        self.env.board.checker.judge_before = cycle_now()
        await host.write("CTRL", CTRL_TRIGGER_ENABLE | CTRL_SCRUB_ENABLE | CTRL_SWAP_START)
        await self.inject(f"the first row of {listed}'s set 1 list", LIST1, (rng.randrange(2 * LIST_ENTRY_CODE_BITS),),
                          lambda: self.rewrite_row(listed, 1))
        await self.inject(f"set 1 scrubber entry {bad_entry} of basket {last}", SCRUB_LIST1, (11, 40),
                          lambda: self.rewrite_scrub_entry(1, bad_entry))
        for task in tasks:
            await task
        start = cycle_now()
        while await host.read("STATUS") & STATUS_SWAP_ACTIVE:
            assert cycle_now() - start < 150_000, "the swap did not end"
            await ClockCycles(self.dut.clk, 1000)
            self.watchdog.progress()
        await self.quiesce()
        traffic.swap_done()
        rebuilding = await self.rebuilding(last)
        self.say(f"swap done, basket {last} rebuilding {rebuilding}")
        assert rebuilding, f"basket {last} whose set 1 entry is bad was not left rebuilding by the swap"
        self.model.tables.baskets[last].rebuilding = True
        for number in numbers[:-1]:
            self.ecc.rebuilt(number)
        await self.rewrite_scrub_entry(1, bad_entry)
        await self.wait_rebuilt([last])
        values = await self.drained("after the swap")
        assert values["status"] == 0, f"ECC_STATUS {values['status']:#x} after the swap"
        assert values[("scrub_list", "UNCORRECTABLE")] >= 1, "the bad set 1 scrubber entry was never counted"
        swaps = await host.read(counter_address("scrub", 0, "SWAP"))
        assert swaps == 1, f"SWAP counts {swaps}"

        # Fire every open basket on the new set
        for lane in range(4):
            self.env.lanes[lane].driver.source.clear_pause_generator()
            self.env.lanes[lane].driver.source.pause = False
        await traffic.probe("probe after the swap", rng)
        self.ecc_final = {(name, "CORRECTED"): (1, None) for name in
                          ("list", "symbol", "scrub_list", "scrub_basket", "leg_state", "leg_config")}
        self.ecc_final.update({("list", "UNCORRECTABLE"): (1, None), ("symbol", "UNCORRECTABLE"): (1, None),
                               ("scrub_list", "UNCORRECTABLE"): (1, None)})

        # The bad set 1 scrubber entry is the first uncorrectable word found since the clear of round 1
        self.ecc_final["uncorrectable_log"] = log_word(MEM_SCRUB_LIST, 0, bad_entry, weight_set=1)


@pyuvm.test()
class EccStressSeed1Test(EccStressTest):
    seed = 1
