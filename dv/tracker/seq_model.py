"""Reference model of channel sequencing, written from the specification (Channels and sequencing)."""

from dataclasses import dataclass, field

CHANNELS = 64
REC_QUOTE, REC_TRADE, REC_HALT, REC_RESUME, REC_SNAPSHOT, REC_HEARTBEAT = 1, 2, 3, 4, 5, 6
FORWARDED_TYPES = {REC_QUOTE, REC_TRADE, REC_HALT, REC_RESUME, REC_SNAPSHOT}


@dataclass
class Record:
    lane: int
    frame: int            # absolute frame count of the lane; the wire carries the low 8 bits
    seq: int
    channel: int = 0
    rtype: int = REC_QUOTE
    ident: int = 0
    px0: int = 0
    px1: int = 0
    first: bool = False
    slice_hash: int = 0
    bucket0: int = 0
    bucket1: int = 0


@dataclass
class Channel:
    committed: int = 0
    speculative: int = 0
    owner: tuple = None
    synced: bool = False
    gap_epoch: int = 0
    pending: list = field(default_factory=list)


@dataclass
class Decision:
    action: str            # killed, bad_channel, duplicate, accept, wait
    committed: bool = False
    gap: bool = False
    forwards: bool = False
    event: str = ""


@dataclass
class VenueModel:
    channels: list = field(default_factory=lambda: [Channel() for _ in range(CHANNELS)])


class SequenceModel:
    """Decides each record from the channel table, and applies verdicts after the records of the same cycle."""

    def __init__(self, gap_hold):
        self.gap_hold = gap_hold
        self.venues = [VenueModel(), VenueModel()]
        self.verdicts = {}          # (lane, absolute frame) -> "commit" or "kill"
        self.skipped = set()        # (venue, channel, seq) passed over by a declared gap or a sync point
        self.effective = {}         # (venue, channel) -> list of seqs that took effect, in order
        self.written = {}           # (venue, channel) -> length of its list at the last host write

    def channel(self, lane, rec):
        return self.venues[lane // 2].channels[rec.channel]

    def decide(self, rec, age):
        """Action for the record at the head of its lane, age cycles after it reached the head."""
        verdict = self.verdicts.get((rec.lane, rec.frame))
        forwards = rec.rtype in FORWARDED_TYPES
        event = "APPLIED" if forwards else ("HEARTBEAT" if rec.rtype == REC_HEARTBEAT else "BAD_TYPE")
        if verdict == "kill":
            return Decision("killed", event="KILLED")
        if rec.channel >= CHANNELS:
            return Decision("bad_channel", event="BAD_CHANNEL")
        ch = self.channel(rec.lane, rec)
        committed = verdict == "commit"
        if not ch.synced:
            if committed:
                return Decision("accept", committed=True, forwards=forwards, event=event)
            return Decision("wait")
        if rec.seq < ch.committed:
            return Decision("duplicate", event="DUPLICATE")
        if ch.owner is not None and ch.owner != (rec.lane, rec.frame):
            return Decision("wait")
        if rec.seq < ch.speculative:
            return Decision("duplicate", event="DUPLICATE")
        if rec.seq == ch.speculative:
            return Decision("accept", committed=committed, forwards=forwards, event=event)
        if age >= self.gap_hold and committed:
            return Decision("accept", committed=True, gap=True, forwards=forwards, event=event)
        return Decision("wait")

    def apply(self, rec, decision):
        """Update the channel for a popped record, and return its gap epoch stamp."""
        venue = rec.lane // 2
        key = (venue, rec.channel)
        # A duplicate that never took effect lies below a host write or past 0xFFFFFFFF, so no twin applies it
        if decision.action == "duplicate" and rec.seq not in self.effective.get(key, []):
            self.skipped.add((venue, rec.channel, rec.seq))
        if decision.action != "accept":
            return None
        ch = self.channel(rec.lane, rec)
        if not ch.synced:
            self.skipped.update((venue, rec.channel, s) for s in range(max(0, rec.seq - 64), rec.seq))
        if decision.gap:
            self.skipped.update((venue, rec.channel, s) for s in range(ch.speculative, rec.seq))
            ch.gap_epoch = (ch.gap_epoch + 1) & 0xFFFF
        if decision.committed:
            ch.committed = ch.speculative = rec.seq + 1
            ch.owner = None
            ch.synced = True
            self.take_effect(key, rec.seq)
        else:
            ch.speculative = rec.seq + 1
            ch.owner = (rec.lane, rec.frame)
            ch.pending.append(rec.seq)
        return ch.gap_epoch

    def take_effect(self, key, seq):
        seqs = self.effective.setdefault(key, [])
        first = len(seqs) == self.written.get(key, 0)
        assert first or seq > seqs[-1], f"channel {key}: sequence {seq} after {seqs[-1]}"
        seqs.append(seq)

    def verdict(self, lane, frame, kill):
        self.verdicts[(lane, frame)] = "kill" if kill else "commit"
        venue = lane // 2
        for index, ch in enumerate(self.venues[venue].channels):
            if ch.owner == (lane, frame):
                if kill:
                    ch.speculative = ch.committed
                else:
                    ch.committed = ch.speculative
                    for seq in ch.pending:
                        self.take_effect((venue, index), seq)
                ch.owner = None
                ch.pending = []

    def set_channel(self, venue, channel, seq, synced):
        ch = self.venues[venue].channels[channel]
        if ch.owner is not None:
            return False
        ch.committed = ch.speculative = seq
        ch.synced = synced
        self.written[(venue, channel)] = len(self.effective.get((venue, channel), []))
        return True
