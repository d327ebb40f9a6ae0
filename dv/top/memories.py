# RAM models of the block, found by walking the hierarchy

from dataclasses import dataclass

from cuckoo import CuckooTable

RAM_MODULES = ("sng_ram_1rw", "sng_ram_1rw_tree", "sng_ram_1r1w")


@dataclass
class Ram:
    path: str
    handle: object
    depth: int
    width: int

    def read(self, address):
        value = self.handle.mem[address].value
        return int(value) if value.is_resolvable else None

    def write(self, address, word):
        self.handle.mem[address].value = word & ((1 << self.width) - 1)


def _parameter(handle, name):
    try:
        return int(getattr(handle, name).value)
    except (AttributeError, ValueError, TypeError):
        return None


def _is_ram(handle):
    try:
        definition = handle._def_name
    except AttributeError:
        definition = None
    if definition in RAM_MODULES:
        return True
    if definition is not None:
        return False
    try:
        handle._id("mem", extended=False)
        return _parameter(handle, "DEPTH") is not None
    except (AttributeError, KeyError):
        return False


found_rams = {}


def find_rams(top):
    """Every RAM wrapper below top, with its hierarchical path, depth and width.

    The walk visits every handle of the design, so its result is kept for the later tests of the simulation.
    """
    if top._name in found_rams:
        return list(found_rams[top._name])
    found = []

    def visit(handle, path, depth):
        if depth > 12:
            return
        for child in handle:
            kind = type(child).__name__
            if kind not in ("HierarchyObject", "HierarchyArrayObject"):
                continue
            name = f"{path}.{child._name}"
            if kind == "HierarchyObject" and _is_ram(child):
                ram_depth = _parameter(child, "DEPTH")
                width = _parameter(child, "WIDTH")
                if ram_depth and width:
                    found.append(Ram(name, child, ram_depth, width))
                continue
            visit(child, name, depth + 1)

    visit(top, top._name, 0)
    found_rams[top._name] = found
    return list(found)


def find_word(rams, address, predicate):
    """RAMs whose word at address satisfies predicate."""
    hits = []
    for ram in rams:
        if address < ram.depth:
            word = ram.read(address)
            if word is not None and predicate(word):
                hits.append(ram)
    return hits


def list_layout(universe):
    """First list row of every leg and weight set, as the universe's bring-up writes the lists."""
    next_row = [[0] * 4, [0] * 4]
    rows = {}
    for weight_set in (0, 1):
        for name, entries in universe.lists[weight_set].items():
            item = universe.instruments[name]
            rows[(item.slice, item.leg, weight_set)] = next_row[weight_set][item.slice]
            next_row[weight_set][item.slice] += (len(entries) + 1) // 2
    return rows


def symbol_layout(universe):
    """Place of every inserted ID, from the insert order of the universe's bring-up."""
    tables = [CuckooTable() for _ in range(4)]
    for name, item in universe.instruments.items():
        if name not in universe.held:
            tables[item.slice].insert(item.ident)
    return {(slice_index, ident): place for slice_index, table in enumerate(tables)
            for ident, place in table.place_of.items()}
