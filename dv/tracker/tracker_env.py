"""Cycle driver and checkers for the sequencer and frame controller testbench."""

import random
from collections import deque

from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly

from seq_model import FORWARDED_TYPES, Record, SequenceModel

LANES = 4
SLICES = 4
SLOTS = 8
EPOCHS = 4
N_DRAIN = 2
EVENTS = ["APPLIED", "DUPLICATE", "KILLED", "BAD_CHANNEL", "BAD_TYPE", "HEARTBEAT", "GAP"]
TBL_INDIRECT, TBL_CHANNEL = 10, 11
HOST_READ, HOST_WRITE = 0, 1
MSG_COMMIT, MSG_KILL = 1, 2
SLOT_FREE = 0

BODY = [("rtype", 8), ("flags", 8), ("channel", 16), ("seq", 32), ("ident", 64), ("px0", 32), ("px1", 32)]
LANE_REC = BODY + [("lane", 2), ("frame", 8), ("first", 1), ("slice_hash", 8), ("bucket0", 10), ("bucket1", 10)]
SLICE_REC = BODY + [("venue_onehot", 2), ("bucket0", 10), ("bucket1", 10), ("gap_epoch", 16),
                    ("spec", 1), ("slot", 3), ("epoch", 2), ("tag", 8)]
VERDICT = [("lane", 2), ("frame", 8), ("kill", 1), ("reason", 4)]
HOST_REQ = [("flip", 18), ("op", 2), ("table_sel", 4), ("addr", 16), ("wdata", 192)]
HOST_RSP = [("ecc_error", 1), ("error", 1), ("rdata", 192)]
ECC_GAP = [("venue", 1), ("channel", 6), ("lane", 2)]
GAP_INHIBIT_CYCLES = 4
MSG = [("kind", 2), ("tag", 8), ("basket", 10), ("side", 1), ("reserved", 11), ("price", 32)]


def bits(signal):
    """Value of a data bus, with unknown bits (unloaded datapath flops) read as 0."""
    text = str(signal.value)
    return int("".join(c if c in "01" else "0" for c in text), 2)


def width(layout):
    return sum(w for _, w in layout)


def pack(layout, values):
    word = 0
    for name, bits in layout:
        word = (word << bits) | (int(values.get(name, 0)) & ((1 << bits) - 1))
    return word


def unpack(layout, word):
    out = {}
    for name, bits in reversed(layout):
        out[name] = word & ((1 << bits) - 1)
        word >>= bits
    return out


LANE_FIFO_DEPTH = 64


class Frame:
    """A frame on its way through the parser: numbered when its first record enters the lane FIFO."""

    def __init__(self, lane, records):
        self.lane = lane
        self.records = deque(records)
        self.carried = list(records)
        self.number = None
        self.kill = None
        self.delay = 0
        self.ready_cycle = None
        self.sent = False
        self.lag = 0
        self.sent_cycle = None

    def __and__(self, mask):
        return self.number & mask

    def __index__(self):
        return self.number

    def __ror__(self, other):
        return other | self.number


class TagUse:
    def __init__(self, lane, frame):
        self.lane = lane
        self.frame = frame
        self.triggers = 0
        self.work = 0
        self.messages = 0


class Env:
    """Drives every input at the falling edge and samples every output in the read-only phase."""

    def __init__(self, dut, gap_hold=8, seed=1):
        self.dut = dut
        self.rng = random.Random(seed)
        self.gap_hold = gap_hold
        self.cycle = 0
        self.slice_ready_prob = 1.0
        self.msg_ready_prob = 1.0
        self.work_cycles = (2, 12)
        self.trigger_prob = 0.0
        self.hold_work = False
        self.sweep_reports = deque()
        self.inhibit_reports = deque()
        self.watchdog = 2000
        self.in_reset = True
        self.failures = []
        self.fresh()

    def fresh(self):
        self.model = SequenceModel(self.gap_hold)
        self.queues = [deque() for _ in range(LANES)]
        self.head_since = [None] * LANES
        self.pending = [False] * LANES
        self.next_frame = [0] * LANES
        self.sources = [deque() for _ in range(LANES)]
        self.verdict_queue = [deque() for _ in range(LANES)]
        self.overflows = 0
        self.carried = []
        self.indirect = [i % SLICES for i in range(256)]
        self.expected = {(s, v): deque() for s in range(SLICES) for v in range(2)}
        self.work = []
        self.trig_queue = deque()
        self.uses = {}
        self.messages = []
        self.dut_events = [[0] * len(EVENTS) for _ in range(LANES)]
        self.model_events = [[0] * len(EVENTS) for _ in range(LANES)]
        self.slot_owner = {}
        self.slot_state = [SLOT_FREE] * SLOTS
        self.releases = 0
        self.host_queue = deque()
        self.host_pending = None
        self.host_results = []
        self.popped = []
        self.forwarded = []
        self.latencies = []
        self.notes = [deque(), deque()]
        self.gap_requests = [deque() for _ in range(SLICES)]
        self.gap_accepted = []
        self.gap_declared = []
        self.last_progress = self.cycle

    # Stimulus
    def frame(self, lane, seqs, channel=0, rtype=None, ident=None):
        """Queue one frame on a lane; seqs holds ints or (channel, seq, rtype) tuples."""
        records = []
        for index, item in enumerate(seqs):
            if isinstance(item, tuple):
                ch, seq, kind = item
            else:
                ch, seq, kind = channel, item, rtype or 1
            ident_value = ident if ident is not None else (ch * 1000 + seq) * 7 + lane // 2
            records.append(Record(
                lane=lane, frame=None, seq=seq, channel=ch, rtype=kind, ident=ident_value,
                px0=seq * 3 & 0xFFFFFFFF, px1=seq * 5 & 0xFFFFFFFF, first=index == 0, slice_hash=(ch * 37 + seq) & 0xFF,
                bucket0=seq & 0x3FF, bucket1=ch & 0x3FF))
        handle = Frame(lane, records)
        self.sources[lane].append(handle)
        return handle

    def verdict(self, lane, handle, kill=False, delay=0):
        """Ask for a frame's verdict: a commit once all its records are queued, a kill once one is."""
        assert handle.lane == lane
        handle.kill = kill
        handle.delay = delay

    def parser(self):
        """Move one record a cycle into the 64-entry lane FIFO and send verdicts in frame order."""
        for lane in range(LANES):
            sources = self.sources[lane]
            if sources:
                frame = sources[0]
                if frame.kill and frame.number is not None:
                    frame.records.clear()
                # A lagging frame sends its commit before its last record shows at the FIFO output
                held = frame.lag and len(frame.records) == 1 and not frame.kill and \
                    (frame.sent_cycle is None or self.cycle < frame.sent_cycle + frame.lag)
                if held and frame.ready_cycle is None:
                    frame.ready_cycle = self.cycle
                if frame.records and not held:
                    if len(self.queues[lane]) >= LANE_FIFO_DEPTH:
                        self.overflows += 1
                        frame.records.clear()
                        frame.kill = True
                        frame.delay = 0
                    else:
                        rec = frame.records.popleft()
                        if frame.number is None:
                            frame.number = self.next_frame[lane]
                            self.next_frame[lane] += 1
                            self.verdict_queue[lane].append(frame)
                        rec.frame = frame.number
                        self.queues[lane].append(rec)
                if not frame.records:
                    sources.popleft()
                    if frame.ready_cycle is None:
                        frame.ready_cycle = self.cycle
        verdicts = []
        for lane in range(LANES):
            queue = self.verdict_queue[lane]
            if queue:
                frame = queue[0]
                if frame.kill is not None and frame.ready_cycle is not None \
                        and self.cycle >= frame.ready_cycle + frame.delay:
                    queue.popleft()
                    frame.sent = True
                    frame.sent_cycle = self.cycle
                    if not frame.kill:
                        self.carried += [(lane // 2, r.channel, r.seq) for r in frame.carried if r.channel < 64]
                    verdicts.append((lane, frame.number, frame.kill))
        return verdicts

    def gap_request(self, slice_index, venue, channel, lane):
        """Queue a gap request of a slice that lost a record of this channel and lane."""
        self.gap_requests[slice_index].append({"venue": venue, "channel": channel, "lane": lane})

    def host(self, op, table, addr, wdata=0):
        self.host_queue.append((op, table, addr, wdata))

    def fail(self, message):
        self.dut._log.error(message)
        self.failures.append(message)

    # One clock cycle
    async def step(self):
        dut = self.dut
        await FallingEdge(dut.clk)
        dut.rst_n.value = 0 if self.in_reset else 1

        verdicts = self.parser()
        verdict_valid = 0
        verdict_data = 0
        for lane, frame, kill in verdicts:
            verdict_valid |= 1 << lane
            word = pack(VERDICT, {"lane": lane, "frame": frame & 0xFF, "kill": kill, "reason": 1 if kill else 0})
            verdict_data |= word << (lane * width(VERDICT))
        dut.verdict_valid.value = verdict_valid
        lane_valid = 0
        lane_data = 0
        for lane in range(LANES):
            if self.queues[lane]:
                rec = self.queues[lane][0]
                lane_valid |= 1 << lane
                values = dict(vars(rec))
                values["frame"] = rec.frame & 0xFF
                lane_data |= pack(LANE_REC, values) << (lane * width(LANE_REC))
                if self.head_since[lane] is None:
                    self.head_since[lane] = self.cycle
        dut.lane_valid.value = lane_valid
        dut.lane_data.value = lane_data

        dut.verdict_data.value = verdict_data

        if self.host_pending is None and self.host_queue:
            self.host_pending = self.host_queue.popleft()
        if self.host_pending is not None:
            op, table, addr, wdata = self.host_pending
            dut.host_req_valid.value = 1
            dut.host_req.value = pack(HOST_REQ, {"op": op, "table_sel": table, "addr": addr, "wdata": wdata})
        else:
            dut.host_req_valid.value = 0

        gap_valid = 0
        gap_data = 0
        for s in range(SLICES):
            if self.gap_requests[s]:
                gap_valid |= 1 << s
                gap_data |= pack(ECC_GAP, self.gap_requests[s][0]) << (s * width(ECC_GAP))
        dut.ecc_gap_valid.value = gap_valid
        dut.ecc_gap_data.value = gap_data

        busy = 0
        for item in self.work:
            busy |= 1 << item["epoch"]
        dut.drain_busy.value = busy
        trig = self.trig_queue.popleft() if self.trig_queue else None
        dut.trig_sent_valid.value = 1 if trig is not None else 0
        dut.trig_sent_tag.value = trig[0] if trig is not None else 0

        inhibit_valid = 0
        inhibit_epoch = 0
        if self.inhibit_reports and self.inhibit_reports[0][0] <= self.cycle:
            _, epoch = self.inhibit_reports.popleft()
            inhibit_valid = 1
            inhibit_epoch = epoch
        dut.drain_inhibit_valid.value = inhibit_valid
        dut.drain_inhibit_epoch.value = inhibit_epoch
        sweep_done = 0
        sweep_token = 0
        if self.sweep_reports and self.sweep_reports[0][0] <= self.cycle:
            _, unit, token = self.sweep_reports.popleft()
            sweep_done = 1 << unit
            sweep_token = token << (2 * unit)
        dut.drain_sweep_done.value = sweep_done
        dut.drain_sweep_token.value = sweep_token

        slice_ready = 0
        for s in range(SLICES):
            if self.rng.random() < self.slice_ready_prob:
                slice_ready |= 1 << s
        dut.slice_ready.value = slice_ready
        msg_ready = 1 if self.rng.random() < self.msg_ready_prob else 0
        dut.msg_ready.value = msg_ready

        await ReadOnly()
        self.sample(lane_valid, verdicts, slice_ready, msg_ready, trig)
        self.sample_gap_requests(gap_valid)
        self.cycle += 1

    def sample(self, lane_valid, verdicts, slice_ready, msg_ready, trig):
        dut = self.dut
        ready = int(dut.lane_ready.value)
        taken = int(dut.lane_take.value)
        epoch = int(dut.epoch.value)
        state = int(dut.slot_state.value)
        self.slot_state = [(state >> (2 * k)) & 3 for k in range(SLOTS)]

        # Pop a head taken in the cycle before, exactly when its lane ready follows the take
        for lane in range(LANES):
            if self.in_reset:
                break
            if self.pending[lane] != bool(ready >> lane & 1):
                self.fail(f"lane {lane} ready {ready >> lane & 1} does not follow its take")
            if self.pending[lane] and ready >> lane & 1:
                self.queues[lane].popleft()
                self.head_since[lane] = None
            if self.pending[lane] and taken >> lane & 1:
                self.fail(f"lane {lane} record taken again before its pop")

        # Decide every head on the state before this cycle, apart from a head already taken
        decisions = {}
        for lane in range(LANES):
            if lane_valid >> lane & 1 and not self.pending[lane]:
                rec = self.queues[lane][0]
                decisions[lane] = self.model.decide(rec, self.cycle - self.head_since[lane])
        self.pending = [False] * LANES
        for lane, decision in decisions.items():
            popped = taken >> lane & 1
            twin = lane ^ 1
            if popped:
                if decision.action == "wait":
                    self.fail(f"lane {lane} record seq {self.queues[lane][0].seq} taken while it must wait")
                    continue
                self.take(lane, decision, epoch)
            elif decision.action in ("killed", "bad_channel", "duplicate") and not (taken >> twin & 1):
                if int(dut.init_done.value) and not self.in_reset:
                    self.fail(f"lane {lane} record seq {self.queues[lane][0].seq} waits needlessly")

        for lane, frame, kill in verdicts:
            self.model.verdict(lane, frame, kill)

        # Slice outputs
        valid = int(dut.slice_valid.value)
        data = bits(dut.slice_data)
        for s in range(SLICES):
            if valid >> s & 1 and slice_ready >> s & 1:
                rec = unpack(SLICE_REC, data >> (s * width(SLICE_REC)))
                self.check_slice(s, rec)

        # Gap notes reach every slice at once
        note_valid = int(dut.gap_note_valid.value)
        if note_valid:
            note = bits(dut.gap_note)
            got = (note >> 16, note & 0xFFFF)
            if note_valid != (1 << SLICES) - 1:
                self.fail(f"gap note reached slices {note_valid:04b} only")
            queue = self.notes[got[0] >> 6]
            if queue and queue[0] == got:
                queue.popleft()
            elif not self.note_of_request(got):
                self.fail(f"unexpected gap note {got}")

        # Verdict messages
        if int(dut.msg_valid.value) and msg_ready:
            self.check_message(unpack(MSG, bits(dut.msg_data)))

        # Events, registered one cycle after their record
        events = int(dut.lane_events.value)
        for lane in range(LANES):
            for index in range(len(EVENTS)):
                if events >> (lane * len(EVENTS) + index) & 1:
                    self.dut_events[lane][index] += 1

        released = int(dut.slot_release.value)
        for k in range(SLOTS):
            if released >> k & 1:
                self.releases += 1
                for item in self.work:
                    if item["spec"] and item["slot"] == k:
                        self.fail(f"slot {k} released while its work is still in flight")
                self.slot_owner.pop(k, None)

        # Host
        if self.host_pending is not None and int(dut.host_req_ready.value):
            self.host_issued = self.host_pending
            self.host_pending = None
            self.host_wait = True
            op, table, addr, wdata = self.host_issued
            if op == HOST_WRITE and table == TBL_CHANNEL and addr < 128:
                accepted = self.model.set_channel(addr >> 6, addr & 63, wdata & 0xFFFFFFFF, bool(wdata >> 80 & 1))
                self.host_issued = (op, table, addr, wdata, not accepted)
            elif op == HOST_WRITE and table == TBL_INDIRECT and addr < 256:
                self.indirect[addr] = wdata & 3
        elif getattr(self, "host_wait", False) and int(dut.host_rsp_valid.value):
            self.host_results.append((self.host_issued, unpack(HOST_RSP, bits(dut.host_rsp))))
            self.host_wait = False

        # Work in the slices: a trigger leaves while its work is still counted
        if trig is not None:
            for item in list(self.work):
                if item is trig[1]:
                    self.work.remove(item)
                    item["use"].work -= 1
        for item in list(self.work):
            if self.hold_work:
                continue
            item["left"] -= 1
            if item["left"] <= 0 and not item.get("queued"):
                if item["trigger"]:
                    item["queued"] = True
                    item["use"].triggers += 1
                    self.trig_queue.append((item["tag"], item))
                else:
                    self.work.remove(item)
                    item["use"].work -= 1

    def sample_gap_requests(self, gap_valid):
        """Take the requests that met ready, and check that the gap's inhibit follows each in time."""
        if self.in_reset:
            return
        ready = int(self.dut.ecc_gap_ready.value)
        for s in range(SLICES):
            if gap_valid >> s & 1 and ready >> s & 1:
                request = self.gap_requests[s].popleft()
                request.update(slice=s, accepted=self.cycle, inhibit=None, noted=None)
                self.gap_accepted.append(request)
                self.model_events[request["lane"]][EVENTS.index("GAP")] += 1
                self.last_progress = self.cycle
        inhibit = int(self.dut.inhibit.value)
        for request in self.gap_accepted + [r for r in self.gap_declared if r["inhibit"] is None]:
            age = self.cycle - request["accepted"]
            if request["inhibit"] is None and inhibit and age > 0:
                request["inhibit"] = age
            if age >= GAP_INHIBIT_CYCLES and not inhibit and not request.get("failed"):
                self.fail(f"no inhibit {age} cycles after the gap request of slice {request['slice']}")
                request["failed"] = True

    def note_of_request(self, got):
        """Match a gap note to an accepted request of its channel, and move the model's gap epoch."""
        venue, channel = got[0] >> 6, got[0] & 63
        for request in self.gap_accepted:
            if request["noted"] is None and (request["venue"], request["channel"]) == (venue, channel):
                ch = self.model.venues[venue].channels[channel]
                ch.gap_epoch = (ch.gap_epoch + 1) & 0xFFFF
                if got[1] != ch.gap_epoch:
                    self.fail(f"gap note {got} of a request, expected epoch {ch.gap_epoch}")
                request["noted"] = self.cycle
                self.gap_accepted.remove(request)
                self.gap_declared.append(request)
                self.last_progress = self.cycle
                return True
        return False

    def take(self, lane, decision, epoch):
        rec = self.queues[lane][0]
        self.pending[lane] = True
        self.last_progress = self.cycle
        self.popped.append((lane, rec, decision))
        if decision.event:
            self.model_events[lane][EVENTS.index(decision.event)] += 1
        if decision.gap:
            self.model_events[lane][EVENTS.index("GAP")] += 1
        stamp = self.model.apply(rec, decision)
        if decision.gap:
            self.notes[lane // 2].append((((lane // 2) << 6) | rec.channel, stamp))
        if decision.action == "accept" and rec.rtype in FORWARDED_TYPES:
            tag = (lane << 6) | (rec.frame & 63)
            use = self.uses.get(tag)
            if use is None or use.frame != rec.frame:
                if use is not None and (use.work or (use.triggers and not use.messages)):
                    self.fail(f"tag {tag:02x} reused by frame {rec.frame} while frame {use.frame} is in flight")
                use = TagUse(lane, rec.frame)
                self.uses[tag] = use
            slice_index = self.indirect[rec.slice_hash]
            self.expected[(slice_index, lane // 2)].append(
                {"rec": rec, "stamp": stamp, "spec": not decision.committed, "epoch": epoch, "tag": tag, "use": use,
                 "cycle": self.cycle})

    def check_slice(self, s, out):
        venue = 0 if out["venue_onehot"] == 1 else 1
        queue = self.expected[(s, venue)]
        if not queue:
            self.fail(f"slice {s}: unexpected record seq {out['seq']}")
            return
        exp = queue.popleft()
        rec = exp["rec"]
        self.last_progress = self.cycle
        checks = {
            "seq": rec.seq, "channel": rec.channel, "rtype": rec.rtype, "ident": rec.ident, "px0": rec.px0,
            "px1": rec.px1, "bucket0": rec.bucket0, "bucket1": rec.bucket1, "gap_epoch": exp["stamp"],
            "spec": int(exp["spec"]), "epoch": exp["epoch"], "tag": exp["tag"],
        }
        for name, value in checks.items():
            if out[name] != value:
                self.fail(f"slice {s}: {name} is {out[name]}, expected {value} (seq {rec.seq})")
        if exp["spec"]:
            slot = out["slot"]
            owner = (rec.lane, rec.frame)
            if self.slot_state[slot] == SLOT_FREE:
                self.fail(f"speculative record on free slot {slot}")
            if self.slot_owner.setdefault(slot, owner) != owner:
                self.fail(f"slot {slot} shared by frames {self.slot_owner[slot]} and {owner}")
        self.forwarded.append((s, out))
        self.latencies.append(self.cycle - exp["cycle"])
        use = exp["use"]
        use.work += 1
        low, high = self.work_cycles
        self.work.append({"epoch": out["epoch"], "left": self.rng.randint(low, high), "spec": exp["spec"],
                          "slot": out["slot"], "tag": exp["tag"], "use": use,
                          "trigger": self.rng.random() < self.trigger_prob})

    def check_message(self, msg):
        tag = msg["tag"]
        use = self.uses.get(tag)
        self.last_progress = self.cycle
        self.messages.append((self.cycle, msg))
        if use is None:
            self.fail(f"verdict message for unused tag {tag:02x}")
            return
        verdict = self.model.verdicts.get((use.lane, use.frame))
        expected = {"commit": MSG_COMMIT, "kill": MSG_KILL}.get(verdict)
        if msg["kind"] != expected:
            self.fail(f"tag {tag:02x}: message kind {msg['kind']}, expected {expected}")
        if use.triggers == 0 or use.work or any(t[0] == tag for t in self.trig_queue):
            self.fail(f"tag {tag:02x}: message before its triggers left")
        if use.messages:
            self.fail(f"tag {tag:02x}: second verdict message")
        use.messages += 1

    # Running
    def idle(self):
        return (not any(self.queues) and not any(self.sources) and not any(self.notes) and not any(self.verdict_queue) and not self.work and not self.trig_queue
                and not any(self.gap_requests) and not self.gap_accepted
                and not any(self.expected.values()) and self.host_pending is None and not self.host_queue
                and all(u.messages or not u.triggers for u in self.uses.values()))

    async def run(self, cycles):
        for _ in range(cycles):
            await self.step()

    async def settle(self, limit=4000, quiet=0):
        """Run until all traffic is done, then quiet more cycles; fail on a stall."""
        start = self.cycle
        while not self.idle():
            await self.step()
            if self.cycle - self.last_progress > self.watchdog:
                raise AssertionError(f"no progress for {self.watchdog} cycles at cycle {self.cycle}")
            if self.cycle - start > limit:
                raise AssertionError(f"traffic not finished after {limit} cycles")
        await self.run(quiet)

    async def host_access(self, op, table, addr, wdata=0):
        count = len(self.host_results)
        self.host(op, table, addr, wdata)
        for _ in range(50):
            await self.step()
            if len(self.host_results) > count:
                return self.host_results[-1][1]
        raise AssertionError("host access not answered")

    async def set_channel(self, venue, channel, seq, synced=True):
        rsp = await self.host_access(HOST_WRITE, TBL_CHANNEL, (venue << 6) | channel, (int(synced) << 80) | seq)
        if self.host_results[-1][0][-1] != bool(rsp["error"]):
            self.fail(f"channel write error flag {rsp['error']} disagrees with the model")
        return rsp

    async def read_channel(self, venue, channel):
        rsp = await self.host_access(HOST_READ, TBL_CHANNEL, (venue << 6) | channel)
        word = rsp["rdata"]
        # Bits 82 and 83 carry bit 32 of C and S
        return {"committed": (word & 0xFFFFFFFF) | (word >> 82 & 1) << 32,
                "speculative": (word >> 32 & 0xFFFFFFFF) | (word >> 83 & 1) << 32,
                "gap_epoch": (word >> 64) & 0xFFFF, "synced": (word >> 80) & 1, "owned": (word >> 81) & 1}

    def check_final(self):
        if self.idle():
            for venue, channel, seq in self.carried:
                if seq not in self.model.effective.get((venue, channel), []) and \
                        (venue, channel, seq) not in self.model.skipped:
                    self.fail(f"venue {venue} channel {channel}: committed sequence {seq} neither applied nor skipped")
        for lane in range(LANES):
            if self.dut_events[lane] != self.model_events[lane]:
                self.fail(f"lane {lane} events {self.dut_events[lane]} expected {self.model_events[lane]}")
        for use_tag, use in self.uses.items():
            if use.triggers and use.messages != 1:
                self.fail(f"tag {use_tag:02x}: {use.messages} verdict messages after {use.triggers} triggers")
        assert not self.failures, f"{len(self.failures)} check(s) failed, first: {self.failures[0]}"


async def start(dut, gap_hold=8, seed=1, reset_cycles=4):
    env = Env(dut, gap_hold=gap_hold, seed=seed)
    Clock(dut.clk, 4, unit="ns").start()
    dut.gap_hold.value = gap_hold
    for name in ["lane_valid", "verdict_valid", "host_req_valid", "drain_busy", "drain_inhibit_valid",
                 "drain_sweep_done", "trig_sent_valid", "lane_data", "verdict_data", "host_req",
                 "drain_inhibit_epoch", "drain_sweep_token", "trig_sent_tag", "ecc_gap_valid", "ecc_gap_data"]:
        getattr(dut, name).value = 0
    dut.slice_ready.value = 0xF
    dut.msg_ready.value = 1
    dut.rst_n.value = 0
    await env.run(reset_cycles)
    env.in_reset = False
    return env
