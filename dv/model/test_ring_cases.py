"""Program checks of the ring cases: each doorbell covers descriptors written before it and
leaves a poisoned entry at its tail."""

import re

import pytest

import asw_model as model
import gen_case

RING_CASES = ["ring_chase", "ring_tail_in_flight", "ring_sizes", "ring_switch"]
TAIL = model.CTX_RING_TAIL
BASE = model.CTX_RING_BASE_LO
SIZE = model.CTX_RING_SIZE


def replay(case):
    """Walks the program and yields (ctx, base, size, tail, entry words) at every doorbell."""
    memory = {}
    for base, words, _ in case.memory.blocks:
        for index, word in enumerate(words.tolist()):
            memory[base + 4 * index] = word
    rings = {}
    for line in case.program.lines:
        words = line.split()
        if words[0] == "mem_write":
            memory[int(words[1], 16)] = int(words[2], 16)
        elif words[0] == "write":
            address, data = int(words[1], 16), int(words[2], 16)
            ctx, offset = address // model.CTX_BLOCK - 1, address % model.CTX_BLOCK
            if ctx < 0:
                continue
            ring = rings.setdefault(ctx, {"base": 0, "size": 1})
            if offset == BASE:
                ring["base"] = data
            elif offset == SIZE:
                ring["size"] = data
            elif offset == TAIL:
                entries = 1 << ring["size"]
                entry = ring["base"] + (data % entries) * model.DESC_BYTES
                yield ctx, ring["base"], entries, data % entries, memory.get(entry, 0)


@pytest.mark.parametrize("name", RING_CASES)
def test_tail_entry_poisoned(name):
    case = gen_case.Case(name, gen_case.case_params(name))
    case.build()
    doorbells = list(replay(case))
    assert doorbells
    for ctx, base, entries, tail, word in doorbells:
        assert word & 0xF == 0, f"context {ctx} rings tail {tail} of {entries} at {base:#x} without poison"


@pytest.mark.parametrize("name", ["ring_chase", "ring_tail_in_flight"])
def test_chase_offsets(name):
    case = gen_case.Case(name, gen_case.case_params(name))
    case.build()
    waits = [int(match[1]) for match in re.finditer(r"^wait (\d+)$", case.program.text(), re.M)]
    assert 0 in waits, "some doorbells follow each other at once"
    assert len(case.contexts[0].runs) * case.contexts[0].strip_rows == case.contexts[0].height
