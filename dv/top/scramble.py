# Random initial memory contents

import random

from cocotb.handle import ArrayObject, HierarchyArrayObject, HierarchyObject


def _children(handle):
    try:
        return list(handle)
    except Exception:
        return []


def find_memories(root, name="mem"):
    """Arrays called name anywhere below root, found by walking the scopes only."""
    found = []
    pending = [root]
    while pending:
        scope = pending.pop()
        for child in _children(scope):
            if isinstance(child, (HierarchyObject, HierarchyArrayObject)):
                pending.append(child)
            elif isinstance(child, ArrayObject) and child._name.split(".")[-1] == name:
                found.append(child)
    return found


def scramble(root, seed, log=print, per_memory=256):
    """Writes random words into every RAM model before reset; returns the number of words written.

    Each memory gets its first and last words and a random sample of the rest, because writing
    every word through the simulator interface takes minutes.
    """
    rng = random.Random(seed)
    memories = find_memories(root)
    words = 0
    for memory in memories:
        indices = list(memory.range)
        chosen = set(indices[:2] + indices[-2:])
        chosen.update(rng.sample(indices, min(per_memory, len(indices))))
        for index in sorted(chosen):
            element = memory[index]
            element.value = rng.getrandbits(len(element))
            words += 1
    log(f"scrambled {len(memories)} memories, {words} words")
    return words
