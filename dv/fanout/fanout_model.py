"""Word layouts and the reference model of the fan-out engine and its list memory."""

import ecc


class Layout:
    """A packed structure, fields listed from the most significant end."""

    def __init__(self, *fields):
        self.fields = []
        offset = sum(width for _, width, *_ in fields)
        self.width = offset
        for name, width, *rest in fields:
            offset -= width
            self.fields.append((name, width, offset, bool(rest and rest[0])))

    def pack(self, **values):
        word = 0
        for name, width, offset, _ in self.fields:
            word |= (values.get(name, 0) & ((1 << width) - 1)) << offset
        return word

    def unpack(self, word):
        out = {}
        for name, width, offset, signed in self.fields:
            value = (word >> offset) & ((1 << width) - 1)
            if signed and value >> (width - 1):
                value -= 1 << width
            out[name] = value
        return out


WALK_TICK, WALK_UNDO, WALK_STATUS, WALK_BASIS = 0, 1, 2, 3
FRESH_SAME, FRESH_GAIN, FRESH_LOSS = 0, 1, 2
UPD_TICK, UPD_UNDO, UPD_STATUS, UPD_BASIS = 0, 1, 2, 4
HOST_READ, HOST_WRITE, HOST_INSERT = 0, 1, 2
TBL_LIST0, TBL_LIST1 = 3, 4
ECC_MEM_LIST = 0
ENTRY_NORMAL, ENTRY_ETF, ENTRY_FX = 0, 1, 2
GROUPS = 8

LIST_ROWS = 6144
ENTRY_BITS = ecc.LIST_ENTRY
CODE_BITS = ecc.code_width(ENTRY_BITS)
ROW_BITS = 2 * CODE_BITS
PATROL_WAIT = 64
REPORTS = 4

# Cycles from a walk's acceptance on an idle engine to the updates of its first row, and the cycles that a row
# with an error in an entry the walk reads adds to its own updates and to every later row
WALK_LATENCY = 5
ROW_FIX_CYCLES = 1

WALK = Layout(
    ("kind", 2), ("leg", 12), ("row1", 13), ("count1", 11), ("row0", 13), ("count0", 11),
    ("d_bid", 33, True), ("d_ask", 33, True), ("etf_bid", 32, True), ("etf_ask", 32, True),
    ("fresh", 2), ("spec", 1), ("slot", 3), ("epoch", 2), ("tag", 8), ("slot_first", 1),
    ("mark", 1), ("mark_pass", 4))
UPD = Layout(
    ("kind", 3), ("basket", 10), ("entry", 2), ("group", 3), ("prod_bid", 65, True), ("prod_ask", 65, True),
    ("raw_bid", 32, True), ("raw_ask", 32, True), ("cov", 33, True), ("crit", 2, True),
    ("spec", 1), ("slot", 3), ("epoch", 2), ("tag", 8), ("slot_first", 1), ("mark", 1), ("mark_pass", 4))
HOST_REQ = Layout(
    ("flip_valid", 1), ("flip_two", 1), ("bit0", 8), ("bit1", 8),
    ("op", 2), ("table", 4), ("addr", 16), ("wdata", 192))
HOST_RSP = Layout(("ecc_error", 1), ("error", 1), ("rdata", 192))
REPORT = Layout(("valid", 1), ("count_only", 1), ("uncorrectable", 1), ("mem", 3), ("set", 1), ("slice", 2), ("addr", 16))
ENTRY = Layout(("group", 3), ("basket", 10), ("weight", 32, True), ("critical", 1), ("kind", 2))


def entry_word(entry):
    return ENTRY.pack(**entry)


def host_row(entry0, entry1=None):
    """The 96-bit row word that a host command carries: entry 0 in bits 47:0, entry 1 in bits 95:48."""
    word = entry_word(entry0)
    if entry1 is not None:
        word |= entry_word(entry1) << ENTRY_BITS
    return word


def split_row(word):
    mask = (1 << ENTRY_BITS) - 1
    return word & mask, (word >> ENTRY_BITS) & mask


class ListMemory:
    """The stored code rows of both list sets, as the host and the patrol leave them."""

    def __init__(self, sets):
        self.sets = sets
        self.rows = [dict() for _ in range(sets)]

    def write(self, set_index, row, word, flips=()):
        data0, data1 = split_row(word)
        code = ecc.encode(data0, ENTRY_BITS) | (ecc.encode(data1, ENTRY_BITS) << CODE_BITS)
        # A bit named twice is flipped twice, so it keeps its value
        for bit in flips:
            if bit < ROW_BITS:
                code ^= 1 << bit
        self.rows[set_index][row] = code

    def code(self, set_index, row):
        return self.rows[set_index].get(row, 0)

    def entries(self, set_index, row):
        """[(data, status)] of both entries of a stored row."""
        code = self.code(set_index, row)
        mask = (1 << CODE_BITS) - 1
        return [ecc.decode(code & mask, ENTRY_BITS), ecc.decode(code >> CODE_BITS & mask, ENTRY_BITS)]

    def repair(self, set_index, row):
        """Write back a row as the patrol does: only when an entry is corrected and none is uncorrectable."""
        status = [s for _, s in self.entries(set_index, row)]
        if ecc.UNCORRECTABLE in status or ecc.CORRECTED not in status:
            return False
        data0, data1 = (d for d, _ in self.entries(set_index, row))
        self.write(set_index, row, data0 | (data1 << ENTRY_BITS))
        return True

    def bad_rows(self):
        """(set, row) of every row that holds an error."""
        out = []
        for set_index in range(self.sets):
            for row in sorted(self.rows[set_index]):
                if any(s != ecc.CLEAN for _, s in self.entries(set_index, row)):
                    out.append((set_index, row))
        return out


class Lists:
    """Membership lists: per leg, entries in ascending basket order, placed from a first row."""

    def __init__(self):
        self.entries = {}

    def add(self, leg, basket, weight, critical=0, kind=ENTRY_NORMAL, group=0):
        self.entries.setdefault(leg, []).append(
            dict(basket=basket, weight=weight, critical=critical, kind=kind, group=group))

    def layout(self, first_row=0):
        """Give every leg its rows; return {leg: (row, count)} and {row: host row word}."""
        pointers, rows = {}, {}
        row = first_row
        for leg in sorted(self.entries):
            entries = sorted(self.entries[leg], key=lambda e: e["basket"])
            self.entries[leg] = entries
            pointers[leg] = (row, len(entries))
            for k in range(0, len(entries), 2):
                rows[row] = host_row(entries[k], entries[k + 1] if k + 1 < len(entries) else None)
                row += 1
        return pointers, rows


def make_walk(leg, pointers, kind=WALK_TICK, d_bid=0, d_ask=0, etf_bid=0, etf_ask=0, fresh=FRESH_SAME,
              epoch=0, tag=0, spec=0, slot=0, slot_first=0, mark=0, mark_pass=0, pointers1=None):
    row0, count0 = pointers
    row1, count1 = pointers1 or (0, 0)
    return dict(kind=kind, leg=leg, row0=row0, count0=count0, row1=row1, count1=count1, d_bid=d_bid, d_ask=d_ask,
                etf_bid=etf_bid, etf_ask=etf_ask, fresh=fresh, spec=spec, slot=slot, epoch=epoch, tag=tag,
                slot_first=slot_first, mark=mark, mark_pass=mark_pass)


def entry_update(walk, entry):
    """The update that one list entry makes of a walk. The ETF entry scales its new prices by its weight, and an FX
    entry carries its leg's effective prices as its group's rates, with products 0 whatever its weight. Both are
    critical and add no coverage."""
    w = entry["weight"]
    kinds = {WALK_TICK: UPD_TICK, WALK_UNDO: UPD_UNDO, WALK_STATUS: UPD_STATUS, WALK_BASIS: UPD_BASIS}
    update = dict(kind=kinds[walk["kind"]], basket=entry["basket"], entry=entry["kind"], group=entry["group"],
                  raw_bid=0, raw_ask=0, cov=0, crit=0)
    priced = entry["kind"] in (ENTRY_ETF, ENTRY_FX)
    if priced:
        update["raw_bid"], update["raw_ask"] = walk["etf_bid"], walk["etf_ask"]
    if entry["kind"] == ENTRY_ETF:
        update["prod_bid"] = w * walk["etf_bid"]
        update["prod_ask"] = w * walk["etf_ask"]
    elif entry["kind"] == ENTRY_FX or walk["kind"] == WALK_STATUS:
        update["prod_bid"] = update["prod_ask"] = 0
    elif w < 0:
        update["prod_bid"], update["prod_ask"] = w * walk["d_ask"], w * walk["d_bid"]
    else:
        update["prod_bid"], update["prod_ask"] = w * walk["d_bid"], w * walk["d_ask"]
    sign = {FRESH_GAIN: 1, FRESH_LOSS: -1, FRESH_SAME: 0}[walk["fresh"]]
    if not priced:
        update["cov"] = sign * abs(w)
    if priced or entry["critical"]:
        update["crit"] = -sign
    for name in ("spec", "slot", "epoch", "tag", "slot_first", "mark", "mark_pass"):
        update[name] = walk[name]
    return update


def walk_result(walk, memory, set_sel=None, swap=False, active_set=0):
    """Expected updates per port and expected reports of one walk over the stored rows.

    Entry 2k goes to port 0 and entry 2k+1 to port 1. A corrected entry is used corrected, and an
    uncorrectable one makes no update. During a swap list 0 and then list 1 are walked, each keeping the
    entries of baskets on its own set.
    """
    ports = ([], [])
    reports = []
    passes = [(0, walk["row0"], walk["count0"]), (1, walk["row1"], walk["count1"])] if swap else \
        [(active_set, walk[f"row{active_set}"], walk[f"count{active_set}"])]
    for set_index, first, count in passes:
        for position in range(count):
            row = first + position // 2
            data, status = memory.entries(set_index, row)[position % 2]
            if status != ecc.CLEAN:
                reports.append(dict(uncorrectable=int(status == ecc.UNCORRECTABLE), set=set_index,
                                    addr=row * 2 + position % 2))
            if status == ecc.UNCORRECTABLE:
                continue
            entry = ENTRY.unpack(data)
            if swap and set_sel[entry["basket"]] != set_index:
                continue
            ports[position % 2].append(entry_update(walk, entry))
    return ports, reports


def walk_row_cycles(walks, memory, active_set=0):
    """Cycles per port, counted from the first walk's acceptance, at which the entries of walks queued back to back
    on an idle engine leave, with both ports ready. One row leaves each cycle in list order, and a row whose read
    entries hold an error leaves ROW_FIX_CYCLES later, pushing every later row back by as much."""
    ports = ([], [])
    cycle = WALK_LATENCY
    for walk in walks:
        first, count = walk[f"row{active_set}"], walk[f"count{active_set}"]
        for row in range((count + 1) // 2):
            used = memory.entries(active_set, first + row)[:min(2, count - 2 * row)]
            if any(status != ecc.CLEAN for _, status in used):
                cycle += ROW_FIX_CYCLES
            for port in range(len(used)):
                ports[port].append(cycle)
            cycle += 1
    return ports
