"""Scrubber tests of a slot released while a swap check waits for its bank."""

import cocotb
from cocotb.triggers import ClockCycles

from scrub_model import RELEASE_DELAY, unpack_counts
from test_scrub import (EV_RETRY, EV_SWAP, POPULATED, ROUND_LIMIT, WATCHDOG, log, mark_speculative, setup,
                        slot_answers, swap_with_releases)


@cocotb.test()
async def test_swap_release_check_waiting(dut):
    """A release while a swap check waits for its bank leaves the offered word as it is, so the check carries the
    count latched when it was formed, and the bank drops that count."""
    bench = await setup(dut, 25)
    await bench.bring_up()
    if not bench.shadow:
        await bench.check_swap_ignored()
        return

    # Read two legs of each of two baskets under their own slot
    world = bench.world
    plan = {1: (6, 1), 3: (7, 0)}
    for number, (slot, _) in plan.items():
        etf = [entry.key for entry in world.sets[1][number].entries if entry.etf]
        mark_speculative(bench, [bench.own_keys[number]] + etf, slot)

    # Release the slot two cycles after the check is offered, and take it at the restart or one cycle after
    holds = {number: (1 << slot, RELEASE_DELAY + late) for number, (slot, late) in plan.items()}
    answered = await swap_with_releases(bench, holds)
    for number, (slot, _) in plan.items():
        fix, answers = answered[number]
        released = bench.env.releases[slot][0]
        reads = len(slot_answers(answers, slot))
        sent = unpack_counts(fix["slot_count"])[slot]
        row = bench.env.rows[number]
        log(dut, f"basket {number}: slot {slot} released in cycle {released}, check offered in cycle "
                 f"{fix['offered']} and taken in cycle {fix['cycle']} with count {sent} of {reads} reads, "
                 f"bank count {row.slot_counts[slot]}")
        assert reads, f"basket {number}: no read of slot {slot}"
        assert fix["offered"] < released and released + RELEASE_DELAY <= fix["cycle"], \
            f"basket {number}: the restart did not fall while the check waited"
        assert sent == reads, f"basket {number}: slot {slot} count {sent}, expected {reads}"
        assert row.slot_counts[slot] == 0 and not row.slot_mask >> slot & 1, \
            f"basket {number}: the bank kept slot {slot}"
    bench.check_rows(range(POPULATED), "after the swap with waiting checks")


@cocotb.test()
async def test_swap_release_at_check_forming(dut):
    """A release whose restart falls in the cycle a swap check is formed clears the slot's count in the check, and
    one whose restart falls in the cycle of the offer does not."""
    bench = await setup(dut, 26)
    await bench.bring_up()
    if not bench.shadow:
        await bench.check_swap_ignored()
        return

    # Read two legs of each of two baskets under their own slot
    world = bench.world
    env = bench.env
    plan = {3: (6, True), 5: (7, False)}
    for number, (slot, _) in plan.items():
        etf = [entry.key for entry in world.sets[1][number].entries if entry.etf]
        mark_speculative(bench, [bench.own_keys[number]] + etf, slot)
    answered = {}

    def record(fix):
        bench.check_sent_values(fix)
        answered[fix["basket"]] = (fix, list(env.answers))

    env.on_check = record
    await bench.pulse_swap()

    # Hold each listed pass at its barrier, then lift it, timing the release from the first pass's offer delay
    delay = None
    for number in (1, *plan):
        await bench.hold_pass(number)
        entries = len(world.sets[1][number].entries)
        await bench.wait_for(lambda: len(env.reads) == entries and not any(env.slice_queue), WATCHDOG,
                             f"reads of basket {number}")
        sent = len(env.fix_log)
        await ClockCycles(dut.clk, 64)
        assert len(env.fix_log) == sent and env.fix_word is None, f"basket {number}: check sent at a held barrier"
        lift = env.cycle + 12
        env.barrier_plan[lift] = False
        if number in plan:
            slot, cleared = plan[number]
            env.release_plan[lift + delay - int(cleared) - RELEASE_DELAY] |= 1 << slot
        await bench.wait_for(lambda: number in answered, WATCHDOG, f"check of basket {number}")
        if delay is None:
            delay = answered[number][0]["offered"] - lift
            log(dut, f"basket {number}: check offered {delay} cycles after the barrier was lifted")
    await bench.wait_for(lambda: int(dut.swap_active.value) == 0, 4 * ROUND_LIMIT, "end of the swap")
    await ClockCycles(dut.clk, 2)
    counts = bench.counts()
    assert counts[EV_SWAP] == 1 and counts[EV_RETRY] == 0, f"{counts}"

    # Clear the count only for a restart before the offer
    for number, (slot, cleared) in plan.items():
        fix, answers = answered[number]
        restart = env.releases[slot][-1] + RELEASE_DELAY
        reads = slot_answers(answers, slot)
        sent = unpack_counts(fix["slot_count"])[slot]
        expected = len([cycle for cycle in reads if cycle > restart]) if restart < fix["offered"] else len(reads)
        log(dut, f"basket {number}: slot {slot} restarts in cycle {restart}, check offered in cycle "
                 f"{fix['offered']} with count {sent} of {len(reads)} reads")
        assert reads, f"basket {number}: no read of slot {slot}"
        assert restart - fix["offered"] == (-1 if cleared else 0), \
            f"basket {number}: restart in cycle {restart} missed the edge at offer {fix['offered']}"
        assert sent == expected, f"basket {number}: slot {slot} count {sent}, expected {expected}"
    bench.check_rows(range(POPULATED), "after the swap with releases at the check")
