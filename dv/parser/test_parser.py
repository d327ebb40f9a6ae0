"""Ingress parser testbench: scapy frames in, queued records, verdicts and counters checked against the model."""

import random
from collections import Counter

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge
from cocotbext.axi import AxiStreamBus, AxiStreamFrame, AxiStreamSource

from frames import (EVENTS, FrameSpec, LaneConfig, ParserModel, QueuedRecord, build_frame, fcs_bad,
                    random_frame_spec, random_record)

LANE = 1
BUDGET = 3
FIFO_DEPTH = 64


def field(value, low, width):
    return (value >> low) & ((1 << width) - 1)


def decode_record(raw):
    body = raw >> 39
    return QueuedRecord(
        rtype=field(body, 184, 8), flags=field(body, 176, 8), channel=field(body, 160, 16),
        seq=field(body, 128, 32), ident=field(body, 64, 64), px0=field(body, 32, 32), px1=field(body, 0, 32),
        lane=field(raw, 37, 2), frame=field(raw, 29, 8), frame_first=field(raw, 28, 1),
        slice_hash=field(raw, 20, 8), bucket0=field(raw, 10, 10), bucket1=field(raw, 0, 10))


def decode_verdict(raw):
    assert field(raw, 13, 2) == LANE, f"verdict from lane {field(raw, 13, 2)}"
    return (field(raw, 5, 8), field(raw, 4, 1), field(raw, 0, 4))


class Bench:
    def __init__(self, dut, cfg=None):
        self.dut = dut
        self.cfg = cfg or LaneConfig(vlan_id=0x123, udp_port=30001)
        self.cycle = 0
        self.beats = []
        self.outputs = []
        self.verdicts = []
        self.events = [0] * len(EVENTS)
        self.head_since = None
        self.ready_prob = 1.0
        self.rng = random.Random(7)
        self.source = None
        self.model = ParserModel(LANE, self.cfg)

    def apply_cfg(self):
        dut, cfg = self.dut, self.cfg
        dut.lane_enable.value = int(cfg.lane_enable)
        dut.vlan_required.value = int(cfg.vlan_required)
        dut.vlan_id.value = cfg.vlan_id
        dut.udp_port.value = cfg.udp_port
        dut.max_frame_bytes.value = cfg.max_frame
        dut.frame_timeout.value = cfg.frame_timeout
        dut.hash_seed.value = cfg.hash_seed

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
        dut.rst_n.value = 0
        dut.enable.value = 1
        dut.rec_ready.value = 1
        dut.s_axis_tvalid.value = 0
        dut.s_axis_tlast.value = 0
        dut.s_axis_tuser.value = 0
        dut.s_axis_tkeep.value = 0
        dut.s_axis_tdata.value = 0
        self.apply_cfg()
        await ClockCycles(dut.clk, 2)
        self.source = AxiStreamSource(AxiStreamBus.from_prefix(dut, "s_axis"), dut.clk)
        await ClockCycles(dut.clk, 2)
        dut.rst_n.value = 1
        cocotb.start_soon(self.monitor())
        cocotb.start_soon(self.drive_ready())

    async def drive_ready(self):
        while True:
            await RisingEdge(self.dut.clk)
            if self.ready_prob < 1.0:
                self.dut.rec_ready.value = int(self.rng.random() < self.ready_prob)

    async def monitor(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            self.cycle += 1
            if not dut.rst_n.value:
                assert not dut.s_axis_tready.value, "tready high in reset"
                continue
            assert int(dut.s_axis_tready.value) == int(dut.enable.value), "tready differs from enable"
            if dut.s_axis_tvalid.value and dut.s_axis_tready.value:
                keep = int(dut.s_axis_tkeep.value)
                count = bin(keep).count("1")
                data = int(dut.s_axis_tdata.value).to_bytes(16, "little")[:count]
                self.beats.append((self.cycle, data, int(dut.s_axis_tlast.value), int(dut.s_axis_tuser.value)))
            if dut.rec_valid.value:
                if self.head_since is None:
                    self.head_since = self.cycle
                if dut.rec_ready.value:
                    self.outputs.append((self.head_since, decode_record(int(dut.rec_data.value))))
                    self.head_since = None
            if dut.verdict_valid.value:
                self.verdicts.append((self.cycle, decode_verdict(int(dut.verdict_data.value))))
            pulses = int(dut.events.value)
            for index in range(len(EVENTS)):
                self.events[index] += (pulses >> index) & 1

    def clear(self):
        self.beats, self.outputs, self.verdicts = [], [], []
        self.events = [0] * len(EVENTS)
        self.head_since = None

    async def send(self, frames):
        for frame in frames:
            await self.source.send(AxiStreamFrame(frame, tuser=[0] * (len(frame) - 1) + [int(fcs_bad(frame))]))

    async def wait_beats(self, count, limit=5000):
        """Wait until the lane has taken a number of beats, failing after a cycle limit."""
        start = self.cycle
        while len(self.beats) < count:
            await RisingEdge(self.dut.clk)
            assert self.cycle - start < limit, f"watchdog: {len(self.beats)} of {count} beats taken"

    async def settle(self, limit=20000):
        """Wait for the source to finish and the queue to drain, failing after a cycle limit."""
        start = self.cycle
        while not self.source.idle() or self.source.active:
            await RisingEdge(self.dut.clk)
            assert self.cycle - start < limit, "watchdog: the source did not finish"
        quiet = 0
        while quiet < 40:
            await RisingEdge(self.dut.clk)
            quiet = 0 if self.dut.rec_valid.value or self.dut.verdict_valid.value else quiet + 1
            assert self.cycle - start < limit, "watchdog: the parser did not drain"

    def frames_seen(self):
        frames, current, cycles = [], b"", []
        for cycle, data, last, user in self.beats:
            current += data
            cycles.append(cycle)
            if last:
                frames.append((current, user, cycles))
                current, cycles = b"", []
        return frames

    def check(self, exact_latency=True, expect=None):
        """Compare everything seen with the model and return the measured latencies."""
        model = self.model
        records, verdicts, counts, prices = [], [], [0] * len(EVENTS), []
        outcomes = []
        for data, user, cycles in self.frames_seen():
            gaps = [0] + [cycles[i] - cycles[i - 1] - 1 for i in range(1, len(cycles))]
            result = model.frame(data, user, gaps)
            records += result.records
            prices += [cycles[int(beat)] for beat in result.price_beats]
            if result.verdict is not None:
                verdicts.append(result.verdict)
            counts[EVENTS.index("FRAME")] += 1
            counts[EVENTS.index("RECORD")] += len(result.records)
            if result.counted:
                counts[EVENTS.index(result.counted)] += 1
            outcomes.append(result.counted or "COMMIT")
        got = [record for _, record in self.outputs]
        assert len(got) == len(records), f"{len(got)} records queued, model expects {len(records)}"
        for index, (seen, want) in enumerate(zip(got, records)):
            assert seen == want, f"record {index}: got {seen}, model {want}"
        got_verdicts = [verdict for _, verdict in self.verdicts]
        assert got_verdicts == verdicts, f"verdicts {got_verdicts}, model {verdicts}"
        for index, name in enumerate(EVENTS):
            assert self.events[index] == counts[index], f"{name}: counted {self.events[index]}, model {counts[index]}"
        if expect is not None:
            assert outcomes == expect, f"outcomes {outcomes}, expected {expect}"
        latencies = [valid - accepted for (valid, _), accepted in zip(self.outputs, prices)]
        if exact_latency:
            assert all(latency == BUDGET for latency in latencies), f"latencies {sorted(set(latencies))}"
        self.dut._log.info("checked %d frames, %d records, %d verdicts, latency %s", len(outcomes), len(records),
                           len(verdicts), sorted(set(latencies)))
        self.dut._log.info("outcomes %s", dict(Counter(outcomes)))
        return latencies


def one_record(rng, **kwargs):
    return FrameSpec(records=[random_record(rng)], **kwargs)


@cocotb.test()
async def test_minimum_frames_latency(dut):
    """One-record frames back to back at one beat a cycle, tagged and untagged, past the frame number wrap, with the
    latency measured."""
    bench = Bench(dut)
    await bench.start()
    rng = random.Random(11)
    frames = []
    for index in range(270):
        frames.append(build_frame(one_record(rng, vlan=bench.cfg.vlan_id if index % 2 else None)))
    assert len(frames[0]) == 78 and len(frames[1]) == 82
    await bench.send(frames)
    await bench.settle()
    cycles = [cycle for cycle, *_ in bench.beats]
    assert cycles == list(range(cycles[0], cycles[0] + len(cycles))), "beats were not back to back"
    latencies = bench.check()
    assert [verdict[0] for _, verdict in bench.verdicts][254:258] == [254, 255, 0, 1]
    dut._log.info("latency from the beat holding byte 23 to the queue output: %d cycles", max(latencies))


@cocotb.test()
async def test_alignments(dut):
    """Every payload alignment: with and without a tag, IP options of 0 to 10 words, several records."""
    bench = Bench(dut)
    await bench.start()
    rng = random.Random(12)
    frames, alignments = [], set()
    for words in range(11):
        for vlan in (None, bench.cfg.vlan_id):
            spec = FrameSpec(records=[random_record(rng) for _ in range(1 + words % 4)], vlan=vlan,
                             ip_option_words=words)
            frames.append(build_frame(spec))
            alignments.add((14 + (4 if vlan is not None else 0) + 20 + 4 * words + 8) % 16)
    dut._log.info("payload offsets modulo 16: %s", sorted(alignments))
    assert alignments == {2, 6, 10, 14}
    await bench.send(frames)
    await bench.settle()
    bench.check()


@cocotb.test()
async def test_header_drops(dut):
    """Each header check drops its frame before any record, counts its reason and sends no verdict."""
    bench = Bench(dut)
    await bench.start()
    rng = random.Random(13)
    vid = bench.cfg.vlan_id
    cases = [
        ("DROP_FILTER", one_record(rng, vlan=vid ^ 1)),
        ("DROP_TYPE", one_record(rng, ethertype=0x86DD)),
        ("DROP_TYPE", one_record(rng, vlan=vid, ethertype=0x0806)),
        ("DROP_IP_HEADER", one_record(rng, ip_version=6)),
        ("DROP_IP_HEADER", one_record(rng, ihl=4)),
        ("DROP_IP_HEADER", one_record(rng, ip_csum=0xBEEF)),
        ("DROP_IP_HEADER", one_record(rng, ip_csum=0xBEEF, ip_option_words=5, vlan=vid)),
        ("DROP_TYPE", one_record(rng, proto=6)),
        ("DROP_FILTER", one_record(rng, ip_flags=1)),
        ("DROP_FILTER", one_record(rng, frag=3)),
        ("DROP_FILTER", one_record(rng, udp_port=30002)),
        ("KILL_LENGTH", one_record(rng, udp_len=44)),
        ("KILL_LENGTH", one_record(rng, udp_len=72)),
        ("KILL_LENGTH", one_record(rng, ip_len=64)),
        ("DROP_EMPTY", FrameSpec(records=[], pad=30)),
        ("DROP_RUNT", FrameSpec(records=[], pad=10)),
        ("DROP_RUNT", FrameSpec(records=[], ethertype=0x0806)),
        ("COMMIT", one_record(rng)),
        ("DROP_FILTER", one_record(rng, ethertype=0x0806, proto=6)),
    ]
    frames = [build_frame(spec) for _, spec in cases]
    assert len(frames[-4]) < 64 and len(frames[-5]) >= 64
    await bench.send(frames[:-1])
    await bench.settle()
    expect = [name for name, _ in cases[:-1]]
    bench.check(expect=expect)

    dut._log.info("lane disabled, then VLAN required")
    bench.clear()
    bench.cfg.lane_enable = False
    bench.apply_cfg()
    await bench.send([frames[-2], frames[-1]])
    await bench.settle()
    bench.check(expect=["DROP_FILTER", "DROP_FILTER"])
    bench.clear()
    bench.cfg.lane_enable = True
    bench.cfg.vlan_required = True
    bench.apply_cfg()
    await bench.send([build_frame(one_record(rng)), build_frame(one_record(rng, vlan=vid)),
                      build_frame(one_record(rng, vlan=vid ^ 0x800))])
    await bench.settle()
    bench.check(expect=["DROP_FILTER", "COMMIT", "DROP_FILTER"])


@cocotb.test()
async def test_end_kills(dut):
    """FCS, truncation, maximum length and UDP checksum kills, a zero UDP checksum and ignored padding."""
    bench = Bench(dut)
    bench.cfg.max_frame = 300
    await bench.start()
    rng = random.Random(14)

    def records(count):
        return [random_record(rng) for _ in range(count)]

    cases = [
        ("KILL_FCS", FrameSpec(records=records(3), corrupt_fcs=True)),
        ("KILL_FCS", FrameSpec(records=records(1), corrupt_fcs=True, vlan=bench.cfg.vlan_id)),
        ("KILL_TRUNC", FrameSpec(records=records(4), truncate=120)),
        ("KILL_TRUNC", FrameSpec(records=records(2), truncate=42 + 32 + 20)),
        ("DROP_RUNT", FrameSpec(records=records(2), truncate=40)),
        ("KILL_TRUNC", FrameSpec(records=records(2), truncate=42 + 64 - 3)),
        ("KILL_MAXLEN", FrameSpec(records=records(9))),
        ("COMMIT", FrameSpec(records=records(7))),
        ("KILL_UDP_CSUM", FrameSpec(records=records(2), udp_csum=0x4321)),
        ("KILL_UDP_CSUM", FrameSpec(records=records(1), udp_csum=0xFFFF, ip_option_words=2)),
        ("COMMIT", FrameSpec(records=records(2), udp_csum=0)),
        ("COMMIT", FrameSpec(records=records(2), pad=5)),
        ("COMMIT", FrameSpec(records=records(1), pad=30, vlan=bench.cfg.vlan_id)),
        ("KILL_TRUNC", FrameSpec(records=records(2), truncate=42 + 64 - 1, corrupt_fcs=True)),
    ]
    frames = [build_frame(spec) for _, spec in cases]
    await bench.send(frames)
    await bench.settle()
    bench.check(expect=[name for name, _ in cases])


@cocotb.test()
async def test_maximum_size(dut):
    """Largest frames under the 1522-byte default limit, one byte over, and a 64-record frame under a raised limit."""
    bench = Bench(dut)
    await bench.start()
    rng = random.Random(15)
    tagged = FrameSpec(records=[random_record(rng) for _ in range(46)], vlan=bench.cfg.vlan_id)
    untagged = FrameSpec(records=[random_record(rng) for _ in range(46)])
    over = FrameSpec(records=[random_record(rng) for _ in range(46)], vlan=bench.cfg.vlan_id, pad=1)
    frames = [build_frame(tagged), build_frame(untagged), build_frame(over)]
    assert [len(frame) for frame in frames] == [1522, 1518, 1523]
    await bench.send(frames)
    await bench.settle()
    bench.check(expect=["COMMIT", "COMMIT", "KILL_MAXLEN"])
    bench.clear()
    bench.cfg.max_frame = 9000
    bench.apply_cfg()
    await bench.send([build_frame(FrameSpec(records=[random_record(rng) for _ in range(64)], ip_option_words=3))])
    await bench.settle()
    bench.check(expect=["COMMIT"])


@cocotb.test()
async def test_timeout(dut):
    """A gap of FRAME_TIMEOUT cycles inside a frame kills it, one cycle less does not, and 0 turns the timer off."""
    bench = Bench(dut)
    bench.cfg.frame_timeout = 20
    await bench.start()
    rng = random.Random(16)

    async def gapped(frame, after_beats, gap):
        await RisingEdge(dut.clk)
        bench.source.pause = False
        await bench.send([frame])
        await bench.wait_beats(len(bench.beats) + after_beats)
        bench.source.pause = True
        await ClockCycles(dut.clk, gap)
        bench.source.pause = False
        await bench.settle()

    frame = build_frame(FrameSpec(records=[random_record(rng) for _ in range(4)]))
    for after, gap in ((1, 40), (6, 19), (6, 20), (6, 30), (3, 25)):
        await gapped(frame, after, gap)
    latencies = bench.check(exact_latency=False)
    outcomes = [verdict for _, verdict in bench.verdicts]
    dut._log.info("verdicts with gaps: %s, latencies %s", outcomes, sorted(set(latencies)))
    assert bench.events[EVENTS.index("KILL_TIMEOUT")] >= 3
    bench.clear()
    bench.cfg.frame_timeout = 0
    bench.apply_cfg()
    await gapped(frame, 5, 300)
    bench.check(exact_latency=False, expect=["COMMIT"])


@cocotb.test()
async def test_overflow(dut):
    """With the output stalled, the record that finds 64 queued kills its frame; the queue then drains in order."""
    bench = Bench(dut)
    await bench.start()
    rng = random.Random(17)
    dut.rec_ready.value = 0
    frames = [build_frame(FrameSpec(records=[random_record(rng) for _ in range(count)]))
              for count in (20, 30, 10, 8, 3, 1)]
    await bench.send(frames)
    start = bench.cycle
    while not bench.source.idle() or bench.source.active:
        await RisingEdge(dut.clk)
        assert bench.cycle - start < 5000, "watchdog"
    await ClockCycles(dut.clk, 20)
    assert not bench.outputs
    dut.rec_ready.value = 1
    await bench.settle()
    bench.model.room = FIFO_DEPTH
    bench.check(exact_latency=False,
                expect=["COMMIT", "COMMIT", "COMMIT", "KILL_OVERFLOW", "KILL_OVERFLOW", "KILL_OVERFLOW"])
    assert len(bench.outputs) == FIFO_DEPTH
    dut._log.info("queue drained after overflow, sending more")
    bench.clear()
    await bench.send([build_frame(FrameSpec(records=[random_record(rng)])) for _ in range(3)])
    await bench.settle()
    bench.model.room = None
    bench.check()


@cocotb.test()
async def test_reset_mid_frame(dut):
    """Reset in the middle of a frame; the beat held over the reset is taken in the first cycle after it."""
    bench = Bench(dut)
    await bench.start()
    rng = random.Random(18)
    inner = build_frame(FrameSpec(records=[random_record(rng) for _ in range(3)]))
    outer = build_frame(FrameSpec(records=[random_record(rng) for _ in range(20)]))
    cut = 16 * 12
    carrier = outer[:cut] + inner
    await bench.source.send(AxiStreamFrame(carrier, tuser=[0] * (len(carrier) - 1) + [int(fcs_bad(inner))]))
    await bench.wait_beats(cut // 16)
    dut.rst_n.value = 0
    await ClockCycles(dut.clk, 3)
    before = [record for _, record in bench.outputs]
    expected_before = ParserModel(LANE, bench.cfg).frame(outer, 0).records
    assert before == expected_before[:len(before)] and before, "records before the reset differ from the model"
    dut._log.info("%d records left before the reset", len(before))
    bench.clear()
    bench.model = ParserModel(LANE, bench.cfg)
    reset_cycle = bench.cycle
    dut.rst_n.value = 1
    await RisingEdge(dut.clk)
    await bench.send([build_frame(FrameSpec(records=[random_record(rng)]))])
    await bench.settle()
    assert bench.beats[0][0] == reset_cycle + 1, "the held beat was not taken in the first cycle after reset"
    bench.check(expect=["COMMIT", "COMMIT"])


@cocotb.test()
async def test_enable(dut):
    """tready follows enable, and a frame waits while it is low."""
    bench = Bench(dut)
    await bench.start()
    rng = random.Random(19)
    dut.enable.value = 0
    await bench.send([build_frame(FrameSpec(records=[random_record(rng)]))])
    await ClockCycles(dut.clk, 30)
    assert not bench.beats
    dut.enable.value = 1
    await bench.settle()
    bench.check(expect=["COMMIT"])


async def random_traffic(dut, seed, count, cfg, ready_prob):
    bench = Bench(dut, cfg)
    bench.ready_prob = ready_prob
    await bench.start()
    rng = random.Random(seed)

    def pauses():
        while True:
            if rng.random() < 0.03:
                yield from [True] * rng.randrange(1, 2 * cfg.frame_timeout + 2)
            yield False

    bench.source.set_pause_generator(pauses())
    frames = []
    for _ in range(count):
        spec = random_frame_spec(rng, cfg)
        if rng.random() < 0.05:
            spec.records = [random_record(rng) for _ in range(rng.randrange(15, 30))]
        frames.append(build_frame(spec))
    dut._log.info("seed %d: sending %d frames", seed, count)
    await bench.send(frames)
    await bench.settle(limit=200000)
    latencies = bench.check(exact_latency=False)
    assert min(latencies) >= BUDGET
    return bench


@cocotb.test()
async def test_random_plain(dut):
    """Random frames with random faults, short input pauses and a busy output, on a fixed seed."""
    cfg = LaneConfig(vlan_id=0x0A5, udp_port=30001, frame_timeout=3, hash_seed=0x0123456789ABCDEF)
    await random_traffic(dut, 101, 250, cfg, 0.8)


@cocotb.test()
async def test_random_vlan(dut):
    """Random frames on a lane that requires its VLAN tag, with another hash seed."""
    cfg = LaneConfig(vlan_required=True, vlan_id=0xFFF, udp_port=0xFFFF, frame_timeout=4,
                     hash_seed=0xFEDCBA9876543210, max_frame=700)
    await random_traffic(dut, 202, 250, cfg, 0.9)


@cocotb.test()
async def test_settings_held(dut):
    """Port filter and length limit changed during a frame apply from the next frame on."""
    bench = Bench(dut)
    await bench.start()
    rng = random.Random(20)
    records = [random_record(rng) for _ in range(3)]
    await bench.send([build_frame(FrameSpec(records=records))])
    await bench.wait_beats(2)
    dut.udp_port.value = 30002
    dut.max_frame_bytes.value = 100
    await bench.settle()
    bench.check(expect=["COMMIT"])
    bench.clear()
    bench.cfg.udp_port = 30002
    bench.cfg.max_frame = 100
    await bench.send([build_frame(FrameSpec(records=records)), build_frame(FrameSpec(records=records,
                                                                                     udp_port=30002))])
    await bench.settle()
    bench.check(expect=["DROP_FILTER", "KILL_MAXLEN"])
