# Rules on the trigger and verdict stream

from collections import Counter, defaultdict

TRIGGER, COMMIT, KILL = 0, 1, 2
WINDOW = 4


class OutputChecker:
    """Checks the observed message stream against the model.

    Exact rules: each tag's triggers are followed by exactly one verdict before the tag appears
    again, every trigger is closed by a verdict at the end, the verdict matches the frame's own
    verdict, and (in exact mode) the committed triggers of every frame equal the model's.
    Rule-based checks, used where timing decides: every trigger belongs to a frame that touched
    its basket, and every committed trigger is justified by a model state of its basket in which
    the condition held at the trigger's price.
    """

    def __init__(self, model, exact=True):
        self.model = model
        self.exact = exact
        self.errors = []
        self.groups = []                       # (tag, [triggers], verdict kind, first trigger cycle)
        self.open = defaultdict(list)
        self.first_cycle = {}
        self.unjudged = set()
        self.judge_before = None               # cycle after which committed triggers are not justified
        self.exact_classes = set()             # twin classes compared exactly even when the test is not exact

    def message(self, kind, tag, basket, side, price, cycle=0):
        if kind == TRIGGER:
            if not self.open[tag]:
                self.first_cycle[tag] = cycle
            self.open[tag].append((basket, side, price))
            if self.judge_before is not None and cycle >= self.judge_before:
                self.unjudged.add((tag, basket, side, price))
        elif kind in (COMMIT, KILL):
            if not self.open[tag]:
                self.errors.append(f"verdict {kind} for tag {tag:#04x} with no trigger before it")
                return
            self.groups.append((tag, self.open.pop(tag), kind, self.first_cycle.pop(tag, 0)))
        else:
            self.errors.append(f"message kind {kind} is not defined")

    def finish(self):
        for tag, pending in self.open.items():
            if pending:
                self.errors.append(f"tag {tag:#04x}: {len(pending)} triggers never got a verdict")
        self._match()
        return self.errors

    @staticmethod
    def _twin_class(frame):
        return (frame.lane // 2, tuple(frame.outcome.records[:frame.outcome.pushed]))

    def _match(self):
        frames = defaultdict(list)
        touched = defaultdict(set)
        for frame in self.model.numbered_frames():
            frames[frame.tag].append(frame)
            if frame.verdict == "commit":
                touched[self._twin_class(frame)] |= frame.baskets

        # A committed copy may apply where the model applied its twin, so both count as touching
        def baskets_of(frame):
            return touched[self._twin_class(frame)] if frame.verdict == "commit" else frame.baskets

        cursor = defaultdict(int)
        matched = defaultdict(list)
        # A group belongs to a frame of its tag that started before its first trigger; the latest such
        # frame is tried first, because earlier uses of the tag may have made no trigger at all
        for tag, triggers, kind, cycle in self.groups:
            want = "commit" if kind == COMMIT else "kill"
            candidates = frames.get(tag, [])
            usable = [p for p in range(cursor[tag], len(candidates))
                      if candidates[p].verdict == want and all(b in baskets_of(candidates[p]) for b, _, _ in triggers)]
            started = [p for p in usable if candidates[p].start_cycle is None or candidates[p].start_cycle <= cycle]
            chosen = None
            if started:
                chosen = candidates[started[-1]]
                cursor[tag] = started[-1] + 1
            if chosen is None:
                self.errors.append(f"tag {tag:#04x}: {len(triggers)} triggers from cycle {cycle} with verdict {want} "
                                   f"match no frame of the tag sent before them ({[str(t) for t in triggers][:4]})")
                continue
            matched[id(chosen)] = (chosen, triggers)
            self._check_held(chosen, triggers, cycle)

        expected = defaultdict(list)
        for frame, trigger in self.model.triggers:
            expected[id(frame)].append((trigger.basket, trigger.side, trigger.price))

        # Committed twin copies carry the same records, and which one applies first is free
        twin_class = self._twin_class

        classes = defaultdict(lambda: ([], []))
        for frame in self.model.numbered_frames():
            if frame.verdict == "commit":
                classes[twin_class(frame)][1].extend(expected.get(id(frame), []))
        for frame, triggers in matched.values():
            if frame.verdict != "commit":
                continue
            if self.exact or twin_class(frame) in self.exact_classes:
                classes[twin_class(frame)][0].extend(triggers)
            else:
                for basket, side, price in triggers:
                    if (frame.tag, basket, side, price) in self.unjudged:
                        continue
                    if not self._justified(frame, basket, side, price):
                        self.errors.append(f"lane {frame.lane} frame {frame.index}: trigger basket {basket} "
                                           f"side {side} price {price} not justified by the model")
        windowed = {twin_class(frame) for frame in self.model.numbered_frames() if frame.in_window}
        for (venue, records), (seen, wanted) in classes.items():
            if self.exact or (venue, records) in self.exact_classes:
                if (venue, records) in windowed:
                    self.errors.append(f"venue {venue} frame with {records[0] if records else None}: evaluated "
                                       f"while the gap inhibit may or may not hold, so it cannot be compared")
                    continue
                if Counter(seen) != Counter(wanted):
                    first = records[0] if records else None
                    self.errors.append(f"venue {venue} frame with {first}: triggers {sorted(seen)}, "
                                       f"expected {sorted(wanted)}")

    def _check_held(self, frame, triggers, cycle):
        start = frame.start_cycle
        if start is None:
            return
        for gap in self.model.inhibit.gaps:
            if gap.declared_high <= start and cycle <= gap.held_until:
                self.errors.append(f"tag {frame.tag:#04x}: trigger at cycle {cycle} from a frame begun at {start}, "
                                   f"after a gap declared by {gap.declared_high} whose inhibit holds until at least "
                                   f"{gap.held_until} ({[str(t) for t in triggers][:4]})")
                return

    def _justified(self, frame, basket, side, price):
        """The condition held at the price in a state the bank could have reached.

        Updates of one basket from different legs meet in an order that is free, so the state seen
        by the trigger's own update is taken as the state before a window of nearby updates plus any
        subset of them that holds the trigger frame's update.
        """
        steps = self.model.history[basket]
        state_of = self.model.tables.baskets[basket]
        config = state_of.config
        own = self._twin_class(frame)
        for index, step in enumerate(steps):
            if step.frame is None or self._twin_class(step.frame) != own:
                continue
            low, high = max(0, index - WINDOW), min(len(steps), index + WINDOW + 1)
            others = [j for j in range(low, high) if j != index]
            for mask in range(1 << len(others)):
                chosen = sorted([index] + [others[b] for b in range(len(others)) if mask >> b & 1])
                state = list(steps[low].before)
                for j in chosen:
                    for place, change in enumerate(steps[j].delta):
                        state[place] += change
                    for place, value in steps[j].sets:
                        state[place] = value
                raw = (state[7], state[6])
                gates = config.enable and state[2] >= config.coverage_threshold and state[3] == 0
                if gates and raw[side] == price and state_of.conditions(tuple(state))[side]:
                    return True
        return False

    def triggers_of(self, want_kind=None):
        return [(tag, t, kind) for tag, triggers, kind, _ in self.groups for t in triggers
                if want_kind is None or kind == want_kind]
