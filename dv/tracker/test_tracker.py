"""Sequencer and frame controller tests."""

import cocotb

from seq_model import REC_HEARTBEAT
from tracker_env import EVENTS, HOST_READ, HOST_WRITE, MSG_KILL, TBL_CHANNEL, TBL_INDIRECT, start

A0, B0, A1, B1 = 0, 1, 2, 3


def log(env, text):
    env.dut._log.info(f"cycle {env.cycle}: {text}")


async def wait_for(env, condition, limit, what):
    for _ in range(limit):
        if condition():
            return
        await env.step()
    raise AssertionError(f"timed out waiting for {what}")


def waiting(env, lane, cycles_at_head):
    return env.queues[lane] and env.head_since[lane] is not None and env.cycle - env.head_since[lane] >= cycles_at_head


@cocotb.test()
async def test_sequence_table(dut):
    """Every row of the sequence table on one channel."""
    env = await start(dut, gap_hold=6)
    log(env, "unsynchronized channel: first record waits for its verdict")
    f = env.frame(A0, [10])
    await env.run(20)
    assert env.queues[A0], "first record of an unsynchronized channel did not wait"
    env.verdict(A0, f)
    await env.settle(quiet=4)
    state = await env.read_channel(0, 0)
    assert state["synced"] and state["committed"] == 11 == state["speculative"], state

    log(env, "s == S with the frame unverdicted: speculative, channel owned")
    fa = env.frame(A0, [11])
    await env.run(6)
    state = await env.read_channel(0, 0)
    assert state["owned"] and state["speculative"] == 12 and state["committed"] == 11, state

    log(env, "owned by another frame: the twin waits, then its copy is a duplicate")
    fb = env.frame(B0, [11, 12])
    await env.run(12)
    assert len(env.queues[B0]) == 2, "twin did not wait on the owner"
    env.verdict(A0, fa)
    await env.run(8)
    log(env, "B's 12 applies speculatively; a kill returns S to C")
    env.verdict(B0, fb, kill=True)
    await env.settle(quiet=4)
    state = await env.read_channel(0, 0)
    assert not state["owned"] and state["speculative"] == 12 == state["committed"], state

    log(env, "s == S with the frame already committed: C = S = s + 1")
    await env.set_channel(0, 8, 0)
    blocker = env.frame(B0, [(8, 0, 1)])
    await env.run(4)
    fc = env.frame(A0, [(8, 0, 1), (0, 12, 1)])
    env.verdict(A0, fc)
    await env.run(12)
    assert len(env.queues[A0]) == 2, "A frame did not wait behind the owned channel"
    env.verdict(B0, blocker)
    await env.settle(quiet=4)
    state = await env.read_channel(0, 0)
    assert state["committed"] == 13 == state["speculative"], state

    log(env, "s > S, committed: held for the gap hold, then declared")
    fd = env.frame(A0, [16])
    env.verdict(A0, fd)
    await env.settle(quiet=4)
    state = await env.read_channel(0, 0)
    assert state["committed"] == 17 and state["gap_epoch"] == 1, state

    log(env, "s > S, unverdicted: waits past the hold until the commit")
    fe = env.frame(A0, [20])
    await env.run(30)
    assert env.queues[A0], "gap declared before its frame committed"
    env.verdict(A0, fe)
    await env.settle(quiet=4)

    log(env, "s < C, heartbeat, unknown type and a bad channel")
    ff = env.frame(B0, [5, (0, 21, REC_HEARTBEAT), (0, 22, 9), (70, 1, 1)])
    env.verdict(B0, ff)
    await env.settle(quiet=4)
    state = await env.read_channel(0, 0)
    assert state["committed"] == 23 and state["gap_epoch"] == 2, state
    env.check_final()


SEQ_TOP = 0xFFFFFFFF


def event_total(env, name):
    return sum(env.dut_events[lane][EVENTS.index(name)] for lane in range(4))


@cocotb.test()
async def test_sequence_top(dut):
    """Sequence number 0xFFFFFFFF applies once, and later records are duplicates until the host writes the channel."""
    env = await start(dut, gap_hold=20, seed=45)
    await env.set_channel(0, 9, SEQ_TOP - 1)
    for seq in (SEQ_TOP - 1, SEQ_TOP):
        log(env, f"sequence {seq:#x} on lane A, then its copy on lane B once A has committed")
        fa = env.frame(A0, [seq], channel=9)
        env.verdict(A0, fa)
        await env.settle(quiet=4)
        fb = env.frame(B0, [seq], channel=9)
        env.verdict(B0, fb)
        await env.settle(quiet=30)
    state = await env.read_channel(0, 9)
    assert state["committed"] == 1 << 32 == state["speculative"] and state["gap_epoch"] == 0, state
    applied, duplicate = env.dut_events[A0][EVENTS.index("APPLIED")], env.dut_events[B0][EVENTS.index("DUPLICATE")]
    assert (applied, duplicate, event_total(env, "GAP")) == (2, 2, 0), env.dut_events

    log(env, "past the top every record of the channel is a duplicate, the wrapped numbers included")
    f = env.frame(A0, [0, 1, SEQ_TOP], channel=9)
    env.verdict(A0, f)
    await env.settle(quiet=30)
    assert env.dut_events[A0][EVENTS.index("DUPLICATE")] == 3, env.dut_events

    log(env, "a repeat of 0xFFFFFFFF inside its own unverdicted frame is a duplicate")
    await env.set_channel(0, 9, SEQ_TOP)
    state = await env.read_channel(0, 9)
    assert state["committed"] == SEQ_TOP == state["speculative"], state
    fa = env.frame(A0, [SEQ_TOP, SEQ_TOP], channel=9)
    await env.run(40)
    assert not env.queues[A0], "repeat of 0xFFFFFFFF waits in its own frame"
    state = await env.read_channel(0, 9)
    assert state["owned"] and state["committed"] == SEQ_TOP and state["speculative"] == 1 << 32, state

    log(env, "a kill returns S to C below the top, and the twin's copy then applies and commits")
    env.verdict(A0, fa, kill=True)
    await env.settle(quiet=4)
    state = await env.read_channel(0, 9)
    assert not state["owned"] and state["committed"] == SEQ_TOP == state["speculative"], state
    fb = env.frame(B0, [SEQ_TOP, SEQ_TOP], channel=9)
    await env.run(10)
    state = await env.read_channel(0, 9)
    assert state["owned"] and state["speculative"] == 1 << 32, state
    env.verdict(B0, fb)
    await env.settle(quiet=30)
    state = await env.read_channel(0, 9)
    assert not state["owned"] and state["committed"] == 1 << 32 == state["speculative"], state

    log(env, "a host write makes the channel live again")
    await env.set_channel(0, 9, 5)
    state = await env.read_channel(0, 9)
    assert state["committed"] == 5 == state["speculative"], state
    f = env.frame(A0, [5], channel=9)
    env.verdict(A0, f)
    await env.settle(quiet=4)
    state = await env.read_channel(0, 9)
    assert state["committed"] == 6 == state["speculative"], state
    assert event_total(env, "GAP") == 0, env.dut_events
    env.check_final()


@cocotb.test()
async def test_a_b_orders(dut):
    """A before B and B before A: every sequence number forwarded once, in order."""
    env = await start(dut, seed=3)
    env.trigger_prob = 0.3
    for venue, (lead, lag) in enumerate([(A0, B0), (B1, A1)]):
        log(env, f"venue {venue}: lane {lead} leads lane {lag}")
        await env.set_channel(venue, 1, 100)
        frames = [[100, 101], [102], [103, 104, 105], [106]]
        for seqs in frames:
            f = env.frame(lead, seqs, channel=1)
            env.verdict(lead, f, delay=3)
        await env.run(4)
        for seqs in frames:
            f = env.frame(lag, seqs, channel=1)
            env.verdict(lag, f, delay=1)
    await env.settle(quiet=150)
    for venue in range(2):
        assert env.model.effective[(venue, 1)] == list(range(100, 107)), env.model.effective
    latency = min(env.latencies)
    log(env, f"lane acceptance to slice valid: {latency} cycles (budget 3)")
    assert latency <= 3
    env.check_final()


@cocotb.test()
async def test_corrupt_a_good_b(dut):
    """A corrupt A copy is killed after forwarding, the good B copy of the same records applies."""
    env = await start(dut, seed=5)
    env.trigger_prob = 1.0
    await env.set_channel(0, 2, 5)
    fa = env.frame(A0, [5, 6], channel=2)
    await env.run(6)
    fb = env.frame(B0, [5, 6], channel=2)
    await env.run(10)
    assert len(env.queues[B0]) == 2, "B copy did not wait for the A frame"
    env.verdict(A0, fa, kill=True)
    env.verdict(B0, fb, delay=10)
    await env.settle(quiet=150)
    assert env.model.effective[(0, 2)] == [5, 6]
    kinds = {msg["tag"]: msg["kind"] for _, msg in env.messages}
    assert kinds.get((A0 << 6) | fa) == MSG_KILL, kinds
    env.check_final()


@cocotb.test()
async def test_committed_frame_sequence(dut):
    """A record applied after its frame committed sets C = S, so the twin copy is a duplicate."""
    env = await start(dut, seed=7)
    await env.set_channel(0, 3, 5)
    await env.set_channel(0, 9, 40)
    log(env, "channel 9 owned by an unverdicted B frame, so A's frame stalls between 5 and 6")
    gb = env.frame(B0, [40], channel=9)
    await env.run(4)
    fa = env.frame(A0, [(3, 5, 1), (9, 40, 1), (3, 6, 1)])
    await env.run(8)
    env.verdict(A0, fa)
    await env.run(4)
    assert len(env.queues[A0]) == 2, "A frame did not stall behind the owned channel"
    env.verdict(B0, gb)
    await env.run(10)
    state = await env.read_channel(0, 3)
    assert state["committed"] == 7 == state["speculative"], state
    log(env, "A's next frame applies 7 and is killed, then B's copy of 6 arrives")
    fa2 = env.frame(A0, [7], channel=3)
    await env.run(4)
    env.verdict(A0, fa2, kill=True)
    await env.run(2)
    gb2 = env.frame(B0, [6], channel=3)
    env.verdict(B0, gb2, delay=2)
    await env.settle(quiet=120)
    assert env.model_events[B0][1] >= 1 and env.model.effective[(0, 3)] == [5, 6], env.model.effective
    env.check_final()


@cocotb.test()
async def test_killed_gap(dut):
    """A corrupted sequence number in a killed frame waits past the hold and declares no gap."""
    env = await start(dut, gap_hold=4, seed=9)
    await env.set_channel(1, 4, 20)
    fa = env.frame(A1, [20, 99], channel=4)
    await env.run(30)
    assert env.queues[A1], "gap-looking record did not wait for its verdict"
    env.verdict(A1, fa, kill=True)
    fb = env.frame(B1, [20, 21], channel=4)
    env.verdict(B1, fb, delay=4)
    await env.settle(quiet=100)
    state = await env.read_channel(1, 4)
    assert state["gap_epoch"] == 0 and state["committed"] == 22, state
    assert sum(env.dut_events[lane][6] for lane in range(4)) == 0
    env.check_final()


@cocotb.test()
async def test_crossed_waits(dut):
    """Each lane waits on a channel the other lane owns; the side-path verdicts release both."""
    env = await start(dut, seed=11)
    await env.set_channel(0, 1, 10)
    await env.set_channel(0, 2, 50)
    fa = env.frame(A0, [(1, 10, 1), (2, 50, 1)])
    fb = env.frame(B0, [(2, 50, 1), (1, 10, 1)])
    await env.run(40)
    assert env.queues[A0] and env.queues[B0], "crossed waits did not both wait"
    env.verdict(A0, fa)
    env.verdict(B0, fb)
    await env.settle(quiet=100)
    assert env.model.effective[(0, 1)] == [10] and env.model.effective[(0, 2)] == [50]
    env.check_final()


@cocotb.test()
async def test_model_counterexamples(dut):
    """Cases the protocol model found: the sync point, a lane moving on before a verdict, an idle lane."""
    env = await start(dut, seed=13)
    env.trigger_prob = 1.0
    log(env, "records below the sync point are duplicates")
    fa = env.frame(A0, [1], channel=5)
    env.verdict(A0, fa)
    await env.run(6)
    fb = env.frame(B0, [0, 1], channel=5)
    env.verdict(B0, fb)
    await env.settle(quiet=80)
    assert env.model.effective[(0, 5)] == [1]

    log(env, "the lane's next frame closes the open frame before its verdict")
    await env.set_channel(0, 6, 0)
    await env.set_channel(0, 7, 0)
    f0 = env.frame(A0, [0], channel=6)
    f1 = env.frame(A0, [(7, 0, 1)])
    await env.run(10)
    env.verdict(A0, f0)
    env.verdict(A0, f1, delay=2)
    await env.settle(quiet=120)

    log(env, "a commit that arrives two cycles before the frame's last record keeps the frame open")
    await env.set_channel(0, 8, 0)
    lagging = env.frame(A0, [0, 1], channel=8)
    lagging.lag = 2
    env.verdict(A0, lagging)
    await env.settle(quiet=120)
    assert env.model.effective[(0, 8)] == [0, 1]

    log(env, "an idle lane closes its open frame on the verdict")
    f2 = env.frame(A0, [1], channel=6)
    await env.run(40)
    env.verdict(A0, f2)
    await env.settle(quiet=120)
    env.check_final()


@cocotb.test()
async def test_slot_exhaustion(dut):
    """Nine speculative frames: the ninth waits for a slot or for its own verdict."""
    env = await start(dut, seed=15)
    env.hold_work = True
    frames = []
    for index in range(9):
        lane = A0 if index < 5 else A1
        venue = lane // 2
        await env.set_channel(venue, 10 + index, 0)
        frames.append((lane, env.frame(lane, [0], channel=10 + index)))
    await env.run(40)
    assert len(env.queues[A1]) == 1, "ninth speculative frame did not wait for a slot"
    log(env, "commit the first frame and let its work drain")
    env.verdict(*frames[0])
    env.hold_work = False
    await wait_for(env, lambda: not env.queues[A1], 400, "a freed slot")
    assert env.popped[-1][2].committed is False, "ninth frame did not take the freed slot"
    for lane, frame in frames[1:]:
        env.verdict(lane, frame)
    await env.settle(quiet=150)
    assert env.releases == 9, env.releases
    env.check_final()


@cocotb.test()
async def test_frame_reuse_hold(dut):
    """Frame n + 64 is held until every piece of work of frame n has drained."""
    env = await start(dut, seed=17)
    env.trigger_prob = 1.0
    await env.set_channel(0, 11, 0)
    env.hold_work = True
    first = env.frame(A0, [0], channel=11)
    env.verdict(A0, first)
    await env.run(8)
    log(env, "63 heartbeat frames, then frame n + 64 with a quote")
    await env.set_channel(0, 12, 0)
    for index in range(63):
        f = env.frame(A0, [(12, index, REC_HEARTBEAT)])
        env.verdict(A0, f)
    late = env.frame(A0, [1], channel=11)
    env.verdict(A0, late)
    await wait_for(env, lambda: waiting(env, A0, 60), 600, "frame n + 64 at the head")
    assert env.queues[A0][0].frame == late.number
    log(env, "release frame n's work")
    env.hold_work = False
    await env.settle(quiet=150)
    tags = [msg["tag"] for _, msg in env.messages]
    assert tags.count(first & 63) == 2, tags
    env.check_final()


@cocotb.test()
async def test_verdict_alias(dut):
    """A verdict for frame n + 64 does not touch frame n's tag, and other lanes never alias."""
    env = await start(dut, seed=19)
    env.trigger_prob = 1.0
    await env.set_channel(0, 13, 0)
    await env.set_channel(0, 14, 0)
    env.hold_work = True
    first = env.frame(A0, [0], channel=13)
    env.verdict(A0, first)
    other = env.frame(B0, [0], channel=14)
    await env.run(10)
    for index in range(63):
        f = env.frame(A0, [(15, index, REC_HEARTBEAT)])
        env.verdict(A0, f)
    late = env.frame(A0, [1], channel=13)
    env.verdict(A0, late, kill=True, delay=80)
    await env.run(200)
    env.verdict(B0, other, kill=True)
    env.hold_work = False
    await env.settle(quiet=200)
    kinds = {(msg["tag"], msg["kind"]) for _, msg in env.messages}
    assert (first & 63, 1) in kinds and ((B0 << 6) | other, MSG_KILL) in kinds, kinds
    env.check_final()


@cocotb.test()
async def test_drain_order_stalled(dut):
    """With the message stream and the slices stalled, each verdict message follows its triggers and drain."""
    env = await start(dut, seed=21)
    env.trigger_prob = 0.7
    env.msg_ready_prob = 0.1
    env.slice_ready_prob = 0.3
    env.work_cycles = (20, 90)
    await env.set_channel(1, 20, 0)
    seq = 0
    for index in range(12):
        lane = A1 if index % 2 == 0 else B1
        f = env.frame(lane, [seq, seq + 1], channel=20)
        env.verdict(lane, f, kill=index % 5 == 4, delay=3)
        await env.run(6)
        if index % 5 != 4:
            seq += 2
    await env.settle(limit=8000, quiet=200)
    env.check_final()


@cocotb.test()
async def test_gap_inhibit(dut):
    """A gap inhibits triggers until every scanner sweeps under the new token; inhibit epochs drain."""
    env = await start(dut, gap_hold=2, seed=23)
    await env.set_channel(0, 21, 0)
    f = env.frame(A0, [5], channel=21)
    env.verdict(A0, f)
    await wait_for(env, lambda: int(dut.gap_sweep.value), 100, "gap sweep")
    await env.run(4)
    token = int(dut.sweep_token.value)
    assert token == 1 and int(dut.inhibit.value)
    env.sweep_reports.append((env.cycle, 0, 0))
    env.sweep_reports.append((env.cycle + 2, 0, token))
    await env.run(10)
    assert int(dut.inhibit.value), "inhibit dropped before every scanner finished"
    env.sweep_reports.append((env.cycle, 1, token))
    await env.run(4)
    assert not int(dut.inhibit.value) and not int(dut.gap_sweep.value)
    log(env, "a freshness loss inhibits until its epoch drains")
    env.inhibit_reports.append((env.cycle, int(dut.epoch.value)))
    await env.run(3)
    assert int(dut.inhibit.value)
    await wait_for(env, lambda: not int(dut.inhibit.value), 200, "inhibit release")
    await env.settle(quiet=20)
    env.check_final()


@cocotb.test()
async def test_host_tables(dut):
    """Indirection routing, channel reads and writes, refused writes and bad requests."""
    env = await start(dut, seed=25)
    rsp = await env.host_access(HOST_WRITE, TBL_INDIRECT, 0x33, 2)
    assert not rsp["error"]
    rsp = await env.host_access(HOST_READ, TBL_INDIRECT, 0x33)
    assert rsp["rdata"] == 2 and not rsp["error"]
    await env.set_channel(1, 30, 0)
    f = env.frame(A1, [0], channel=30)
    f.records[-1].slice_hash = 0x33
    await env.run(6)
    rsp = await env.set_channel(1, 30, 500)
    assert rsp["error"], "write to an owned channel was accepted"
    env.verdict(A1, f)
    await env.settle(quiet=40)
    assert env.forwarded and env.forwarded[-1][0] == 2, "record not routed by the indirection table"
    for table, addr in [(TBL_INDIRECT, 256), (TBL_CHANNEL, 128), (3, 0)]:
        rsp = await env.host_access(HOST_READ, table, addr)
        assert rsp["error"], f"table {table} address {addr} not refused"
    env.check_final()


async def random_traffic(env, cycles, channels=4):
    """Both venues, copies with losses, corruption, kills and random verdict delays."""
    rng = env.rng
    next_seq = {(v, c): 1000 for v in range(2) for c in range(channels)}
    for venue in range(2):
        for channel in range(channels):
            await env.set_channel(venue, channel, 1000)
    end = env.cycle + cycles
    while env.cycle < end:
        venue = rng.randrange(2)
        size = rng.randint(1, 3)
        items = []
        for _ in range(size):
            channel = rng.randrange(channels)
            items.append((channel, next_seq[(venue, channel)], rng.choice([1, 1, 2, 5, 6])))
            next_seq[(venue, channel)] += 1
        for lane in (2 * venue, 2 * venue + 1):
            if rng.random() < 0.1:
                continue
            copy = list(items)
            kill = rng.random() < 0.15
            if kill and rng.random() < 0.5:
                index = rng.randrange(len(copy))
                channel, seq, kind = copy[index]
                copy[index] = (channel, seq + rng.choice([-3, 5, 40]), kind)
            f = env.frame(lane, copy)
            env.verdict(lane, f, kill=kill, delay=rng.randint(0, 12))
        await env.run(rng.randint(1, 6))


@cocotb.test()
async def test_random_traffic(dut):
    """Random A/B traffic with backpressure, checked record by record against the model."""
    env = await start(dut, gap_hold=10, seed=27)
    env.trigger_prob = 0.3
    env.slice_ready_prob = 0.7
    env.msg_ready_prob = 0.6
    await random_traffic(env, 2500)
    await env.settle(limit=6000, quiet=200)
    log(env, f"{len(env.forwarded)} records forwarded, {len(env.messages)} verdict messages")
    assert len(env.forwarded) > 300
    env.check_final()


@cocotb.test()
async def test_reset_mid_traffic(dut):
    """Reset in the middle of traffic, a host access in the first cycle after it, then traffic again."""
    env = await start(dut, gap_hold=10, seed=29)
    env.trigger_prob = 0.3
    await random_traffic(env, 400)
    log(env, "reset with traffic in flight")
    env.in_reset = True
    await env.run(1)
    assert not int(dut.lane_ready.value) and not int(dut.host_req_ready.value)
    await env.run(2)
    env.fresh()
    env.in_reset = False
    env.host(HOST_READ, TBL_CHANNEL, 0)
    await env.run(1)
    assert int(dut.slot_state.value) == 0 and int(dut.msg_valid.value) == 0
    await wait_for(env, lambda: env.host_results, 10, "host answer after reset")
    word = env.host_results[-1][1]["rdata"]
    assert word == 0, f"channel not unsynchronized after reset: {word:x}"
    await random_traffic(env, 400)
    await env.settle(limit=4000, quiet=200)
    env.check_final()


@cocotb.test()
async def test_ecc_gap_request(dut):
    """A slice's gap request declares a gap: new epoch, note, GAP on its lane and the inhibit, with C, S and sync kept."""
    env = await start(dut, gap_hold=4, seed=41)
    await env.set_channel(0, 5, 100)
    before = await env.read_channel(0, 5)
    unsynced = await env.read_channel(1, 9)

    log(env, "request from slice 2 for venue 0 channel 5, lane B0")
    env.gap_request(2, 0, 5, B0)
    await wait_for(env, lambda: env.gap_declared, 40, "gap of the request")
    request = env.gap_declared[-1]
    assert request["inhibit"] is not None and request["inhibit"] <= 4, request
    log(env, f"inhibit {request['inhibit']} cycles after the request was taken")
    await env.run(4)
    assert int(dut.gap_sweep.value) and int(dut.inhibit.value)
    after = await env.read_channel(0, 5)
    assert after["gap_epoch"] == before["gap_epoch"] + 1, after
    for name in ("committed", "speculative", "synced", "owned"):
        assert after[name] == before[name], f"{name} changed: {before} -> {after}"

    log(env, "the sweep ends the gap's inhibit once every scanner has swept under the new token")
    token = int(dut.sweep_token.value)
    env.sweep_reports.append((env.cycle, 0, token))
    env.sweep_reports.append((env.cycle + 1, 1, token))
    await env.run(6)
    assert not int(dut.inhibit.value) and not int(dut.gap_sweep.value)

    log(env, "an unsynchronized channel stays unsynchronized")
    env.gap_request(0, 1, 9, A1)
    await wait_for(env, lambda: len(env.gap_declared) == 2, 40, "gap of the second request")
    state = await env.read_channel(1, 9)
    assert state["gap_epoch"] == unsynced["gap_epoch"] + 1 and not state["synced"], state

    log(env, "a channel owned by an unverdicted frame keeps its owner and S, and the commit still applies")
    await env.set_channel(0, 7, 40)
    owner = env.frame(A0, [40, 41], channel=7)
    await env.run(12)
    before = await env.read_channel(0, 7)
    assert before["owned"] and before["speculative"] == 42 and before["committed"] == 40, before
    env.gap_request(3, 0, 7, A0)
    await wait_for(env, lambda: len(env.gap_declared) == 3, 40, "gap of the owned channel")
    state = await env.read_channel(0, 7)
    assert state["gap_epoch"] == before["gap_epoch"] + 1, state
    for name in ("committed", "speculative", "synced", "owned"):
        assert state[name] == before[name], f"{name} changed: {before} -> {state}"
    env.verdict(A0, owner)
    await env.settle(quiet=4)
    state = await env.read_channel(0, 7)
    assert state["committed"] == 42 == state["speculative"] and not state["owned"], state

    log(env, "the next record of the channel carries the new stamp")
    f = env.frame(A0, [100], channel=5)
    env.verdict(A0, f)
    await env.settle(quiet=8)
    state = await env.read_channel(0, 5)
    assert state["committed"] == 101 and state["gap_epoch"] == 1, state
    env.check_final()


@cocotb.test()
async def test_ecc_gap_meets(dut):
    """Requests of every slice at once, back to back, and against the sequencer's own gaps: none is lost."""
    env = await start(dut, gap_hold=3, seed=43)
    channels = {(0, 30): None, (0, 31): None, (1, 32): None, (0, 33): None}
    for venue, channel in channels:
        await env.set_channel(venue, channel, 50)
        channels[(venue, channel)] = await env.read_channel(venue, channel)

    log(env, "one request from each slice in the same cycle")
    for slice_index, (venue, channel) in enumerate(channels):
        env.gap_request(slice_index, venue, channel, 2 * venue + (slice_index & 1))
    await wait_for(env, lambda: len(env.gap_declared) == 4, 60, "four gaps")
    assert all(r["inhibit"] is not None and r["inhibit"] <= 4 for r in env.gap_declared), env.gap_declared
    order = [r["slice"] for r in env.gap_declared if r["venue"] == 0]
    assert sorted(order) == [0, 1, 3], f"venue 0 served slices {order}"

    log(env, "three requests queued in each slice for one venue, served in turn")
    start_count = len(env.gap_declared)
    for _ in range(3):
        for slice_index in range(4):
            env.gap_request(slice_index, 0, 30 + (slice_index % 2), A0)
    await wait_for(env, lambda: len(env.gap_declared) == start_count + 12, 200, "twelve gaps")
    served = [r["slice"] for r in env.gap_declared[start_count:]]
    for index in range(0, 12, 4):
        assert sorted(served[index:index + 4]) == [0, 1, 2, 3], f"unfair service order {served}"

    log(env, "requests while the lanes declare gaps of their own")
    for seq_base, channel in ((10, 20), (30, 21), (50, 22), (70, 23)):
        await env.set_channel(0, channel, seq_base)
    start_count = len(env.gap_declared)
    for step in range(6):
        for channel in (20, 21, 22, 23):
            seq = {20: 10, 21: 30, 22: 50, 23: 70}[channel] + 3 * step + 2
            lane = A0 if channel % 2 else B0
            f = env.frame(lane, [seq], channel=channel)
            env.verdict(lane, f)
        for slice_index in range(4):
            env.gap_request(slice_index, 0, 30 + (slice_index % 2), B0 if slice_index < 2 else A0)
        await env.run(3)
    await env.settle(quiet=8)
    assert len(env.gap_declared) == start_count + 24, f"{len(env.gap_declared) - start_count} requests declared"
    lane_gaps = sum(1 for _, _, decision in env.popped if decision.gap)
    assert lane_gaps > 0, "the lanes declared no gap of their own"
    log(env, f"{lane_gaps} lane gaps and {len(env.gap_declared)} requested gaps declared")

    for (venue, channel), before in channels.items():
        after = await env.read_channel(venue, channel)
        for name in ("committed", "speculative", "synced", "owned"):
            assert after[name] == before[name], f"channel {venue}/{channel} {name} changed: {before} -> {after}"
        declared = sum(1 for r in env.gap_declared if (r["venue"], r["channel"]) == (venue, channel))
        assert after["gap_epoch"] == (before["gap_epoch"] + declared) & 0xFFFF, after
    env.check_final()
