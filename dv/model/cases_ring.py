"""Descriptor ring cases: doorbells that meet the fetch, the smallest and largest rings, and rings
that are moved, resized or restarted between uses."""

from __future__ import annotations

import dataclasses

import asw_model as model
from asw_model import ctx_reg
from cases_scatter import generator

# Word 0 of an entry beyond the tail. Type 0 faults DESC_TYPE as soon as it is read, so a fetch
# past the tail stops the context.
POISON = 0
# Cycles that an empty ring is watched for a fetch that must not come
EMPTY_WATCH = 400
# Bound on the cycles of one chase job from its doorbell to its fence, at up to 400 cycles of latency
STEP_CYCLES = 4000
# Spread of the upper tail bits, which the ring size masks off
TAIL_SPREAD = 37


class Ring:
    """A ring whose descriptors the program writes through the memory model's backdoor, one entry
    ahead of each doorbell, with the entry at the tail poisoned."""

    def __init__(self, program: model.Program, base: int, log2: int):
        self.program = program
        self.base = base
        self.entries = 1 << log2

    def entry(self, index: int) -> int:
        return self.base + (index % self.entries) * model.DESC_BYTES

    def put(self, index: int, job: model.WarpJob):
        for offset, word in enumerate(job.words()):
            self.program.mem_write(self.entry(index) + 4 * offset, word)

    def poison(self, index: int):
        self.program.mem_write(self.entry(index), POISON)

    def tail(self, index: int, count: int) -> int:
        """Doorbell value for ring index, with upper bits that the ring size masks off."""
        spread = model.round_up(4096, self.entries) // self.entries
        return index % self.entries + self.entries * ((count * TAIL_SPREAD) % spread)


def band_jobs(context, count: int, first: int = 0):
    """count jobs of one strip each over consecutive bands of the context's surface."""
    rows = context.strip_rows
    return [context.job(first_row=(first + index) * rows, rows=rows) for index in range(count)]


def check_pointers(program: model.Program, ctx: int, ring: Ring, index: int):
    program.read(ctx_reg(ctx, model.CTX_RING_HEAD), index % ring.entries)
    program.read(ctx_reg(ctx, model.CTX_RING_TAIL), index % ring.entries)


def check_clean(program: model.Program, ctx: int, fence: int):
    program.read(ctx_reg(ctx, model.CTX_FENCE), fence)
    program.read(ctx_reg(ctx, model.CTX_FAULT_CAUSE), model.FAULT_NONE, 0xF)
    program.read(ctx_reg(ctx, model.CTX_EVENT), 0, model.EVENT_FAULT | model.EVENT_STOPPED)


def chase_steps(params: dict) -> list[list[int]]:
    """Doorbell offsets of each step, in cycles from the step's first doorbell access."""
    after = params.get("after", [])
    return [[0, offset] + [offset + extra for extra in after]
            for first, last, step in params["sweeps"] for offset in range(first, last + 1, step)]


def scenario_ring_chase(case):
    """Each step rings one descriptor and then, at an offset swept from step to step, each further
    descriptor one ahead of the tail, so that the tail moves in every cycle from the fetch of the
    first descriptor through its decode, the advance of RING_HEAD and the job's completion. The
    entry at the tail is poisoned whenever the tail moves, so a fetch past the tail faults, and
    every job writes its own band of the surface once."""
    gen = generator(case)
    program = case.program
    context, = case.contexts
    ctx = context.ctx
    steps = chase_steps(case.params)
    jobs = band_jobs(context, sum(len(offsets) for offsets in steps))
    assert context.height == len(jobs) * context.strip_rows, "every band is written once"
    context.ring_jobs = 0
    ring = Ring(program, context.ring_base, context.ring_log2)
    assert max(len(offsets) for offsets in steps) < ring.entries
    budget = context.budget()

    gen.prologue(program, case.variant)
    model.program_context(program, context.setup())
    ring.poison(0)
    done = 0
    for number, offsets in enumerate(steps):
        program.comment(f"step {number}: doorbells at {offsets} cycles, ring entries "
                        f"{done % ring.entries} to {(done + len(offsets) - 1) % ring.entries}")
        previous = None
        for offset in offsets:
            if previous is not None:
                # A write's access phase is its second cycle, so the next access comes offset cycles later
                assert offset - previous >= model.APB_CYCLES
                program.wait(offset - previous - model.APB_CYCLES)
            ring.put(done, jobs[done].job)
            ring.poison(done + 1)
            done += 1
            model.program_doorbell(program, ctx, ring.tail(done, done))
            previous = offset
        model.program_wait_fence(program, ctx, done, offsets[-1] + STEP_CYCLES * len(offsets))
        check_pointers(program, ctx, ring, done)
    program.wait(EMPTY_WATCH)
    program.comment("the ring is empty at its tail, and the poisoned entry there was never fetched")
    check_pointers(program, ctx, ring, done)
    gen.finish(program, [context], {ctx: done}, budget)
    check_clean(program, ctx, done)
    context.add_expected(case.expect, done)
    case.strip_checked.add(ctx)
    case.max_cycles = sum(offsets[-1] + STEP_CYCLES * len(offsets) for offsets in steps) + 2 * budget


def scenario_ring_sizes(case):
    """The smallest ring (RING_SIZE 1, one descriptor at a time) wraps at every job, with tails
    written above the ring size and tails that equal the head modulo the size, which must fetch
    nothing. The largest ring (RING_SIZE 12) is filled to its size minus one descriptor, which
    takes RING_HEAD to 4095, and then rung past its end, so the head wraps to 0. Every entry
    past a tail is poisoned."""
    gen = generator(case)
    program = case.program
    small = next(c for c in case.contexts if c.ring_log2 == 1)
    large = next(c for c in case.contexts if c.ring_log2 == 12)
    small_ring = Ring(program, small.ring_base, small.ring_log2)
    large_ring = Ring(program, large.ring_base, large.ring_log2)
    tails = case.params["small_tails"]
    head = 0
    real = 0
    for tail in tails:
        if tail % small_ring.entries != head:
            real += 1
            head = tail % small_ring.entries
    band_jobs(small, real)
    small.ring_jobs = 0
    lap = large_ring.entries - 1
    wrap = case.params["wrap_jobs"]

    # One lap of identical jobs over band 0, then distinct bands across the wrap
    for _ in range(lap):
        large.job(first_row=0, rows=large.strip_rows, signal=False)
    wrap_jobs = band_jobs(large, wrap, first=1)
    large.ring_jobs = lap
    budget = small.budget() + large.budget()

    gen.prologue(program, case.variant)
    for context in (small, large):
        model.program_context(program, context.setup())

    program.comment(f"context {large.ctx}: {lap} descriptors fill the ring of {large_ring.entries}")
    model.program_doorbell(program, large.ctx, lap)

    program.comment(f"context {small.ctx}: a ring of two entries, tails {[hex(t) for t in tails]}")
    head = 0
    used = 0
    for tail in tails:
        if tail % small_ring.entries == head:
            program.comment(f"tail {tail:#x} equals the head {head} modulo the size: nothing is fetched")
            model.program_doorbell(program, small.ctx, tail)
            program.wait(EMPTY_WATCH)
            program.read(ctx_reg(small.ctx, model.CTX_RING_HEAD), head)
            program.read(ctx_reg(small.ctx, model.CTX_RING_TAIL), head)
            check_clean(program, small.ctx, used)
            continue
        assert tail % small_ring.entries == (head + 1) % small_ring.entries
        small_ring.put(head, small.runs[used].job)
        small_ring.poison(head + 1)
        used += 1
        head = (head + 1) % small_ring.entries
        model.program_doorbell(program, small.ctx, tail)
        model.program_wait_fence(program, small.ctx, used, budget)
        program.read(ctx_reg(small.ctx, model.CTX_RING_HEAD), head)
        program.read(ctx_reg(small.ctx, model.CTX_RING_TAIL), tail % small_ring.entries)
    check_clean(program, small.ctx, used)

    program.comment(f"context {large.ctx}: the lap ends at RING_HEAD {lap}")
    program.poll(ctx_reg(large.ctx, model.CTX_RING_HEAD), lap, 0xFFF, 40 * large.budget())
    model.program_wait_idle(program, budget)
    program.read(ctx_reg(large.ctx, model.CTX_FENCE), 0)
    program.comment(f"{wrap} descriptors from entry {lap} across the end of the ring")
    for index in range(wrap):
        large_ring.put(lap + index, wrap_jobs[index].job)
    large_ring.poison(lap + wrap)
    model.program_doorbell(program, large.ctx, large_ring.tail(lap + wrap, 1))
    model.program_wait_fence(program, large.ctx, wrap, budget)
    check_pointers(program, large.ctx, large_ring, lap + wrap)
    program.wait(EMPTY_WATCH)
    check_pointers(program, large.ctx, large_ring, lap + wrap)

    gen.finish(program, [small, large], {small.ctx: used, large.ctx: wrap}, budget)
    check_clean(program, large.ctx, wrap)
    small.add_expected(case.expect, used)
    large.add_expected(case.expect, wrap)
    case.strip_checked.add(small.ctx)
    case.max_cycles = 60 * large.budget() + 4 * budget


def scenario_ring_switch(case):
    """One context moves its ring between uses: a ring of four grows to eight with RING_HEAD at 3,
    the ring base moves with RING_HEAD at 7 and the next jobs wrap there, a context with a job
    hung on its fence and the next descriptor fetched behind it is aborted and reset and enabled at
    once with no doorbell, a third ring of two entries is set up and rung right after a reset, and
    a stop and reset with RING_HEAD at 1 is followed at once by ENABLE and a doorbell. Each entry
    is poisoned once it has been used and whenever it lies at the tail, so a fetch with a stale
    size, base or head faults."""
    gen = generator(case)
    program = case.program
    context, = case.contexts
    ctx = context.ctx
    assert context.ring_log2 == 5, "three rings of eight entries share the reserved space"
    rings = {name: context.ring_base + 0x400 * index for index, name in enumerate(("first", "second", "third"))}
    jobs = band_jobs(context, context.height // context.strip_rows)
    context.ring_jobs = 0
    budget = context.budget()
    control = ctx_reg(ctx, model.CTX_CONTROL)
    status = ctx_reg(ctx, model.CTX_STATUS)
    head = ctx_reg(ctx, model.CTX_RING_HEAD)
    tail = ctx_reg(ctx, model.CTX_RING_TAIL)
    size = ctx_reg(ctx, model.CTX_RING_SIZE)
    base = ctx_reg(ctx, model.CTX_RING_BASE_LO)
    fence = ctx_reg(ctx, model.CTX_FENCE)

    hung = jobs[9]
    hung.job.wait, hung.job.wait_value = True, 0x100
    for run in (jobs[9], jobs[10]):
        run.writes_output = False

    gen.prologue(program, case.variant)
    model.program_context(program, dataclasses.replace(context.setup(), ring_log2=2))
    first = Ring(program, rings["first"], 2)

    program.comment("ring of four: three jobs")
    for index in range(3):
        first.put(index, jobs[index].job)
    first.poison(3)
    model.program_doorbell(program, ctx, 3)
    model.program_wait_fence(program, ctx, 3, budget)
    program.read(head, 3)
    for index in range(3):
        first.poison(index)

    program.comment("the ring grows to eight entries with RING_HEAD at 3, so it no longer wraps after entry 3")
    model.program_disable(program, ctx, budget)
    program.write(size, 3)
    program.read(size, 3)
    program.read(head, 3)
    program.read(tail, 3)
    first = Ring(program, rings["first"], 3)
    for index in range(3, 7):
        first.put(index, jobs[index].job)
    first.poison(7)
    program.write(control, model.CONTROL_ENABLE)
    model.program_doorbell(program, ctx, 7)
    model.program_wait_fence(program, ctx, 7, budget)
    program.read(head, 7)
    for index in range(3, 8):
        first.poison(index)

    program.comment("the ring moves to a new base with RING_HEAD at 7, and the next two jobs wrap there")
    model.program_disable(program, ctx, budget)
    program.write(base, rings["second"] & 0xFFFF_FF00)
    second = Ring(program, rings["second"], 3)
    second.put(7, jobs[7].job)
    second.put(8, jobs[8].job)
    second.poison(9)
    program.write(control, model.CONTROL_ENABLE)
    model.program_doorbell(program, ctx, 9)
    model.program_wait_fence(program, ctx, 9, budget)
    check_pointers(program, ctx, second, 9)
    second.poison(7)
    second.poison(8)

    program.comment("a job hung on its fence holds the warp slot, and the descriptor behind it is fetched")
    second.put(9, jobs[9].job)
    second.put(10, jobs[10].job)
    second.poison(11)
    model.program_doorbell(program, ctx, 11)
    program.poll(head, 2, 0xFFF, budget)
    program.wait(EMPTY_WATCH)
    program.read(status, model.STATE_RUN | model.STATUS_JOBS, 0x103)
    program.read(fence, 9)
    program.write(control, model.CONTROL_ENABLE | model.CONTROL_ABORT)
    program.poll(status, model.STATE_STOPPED, 3, budget)
    program.read(head, 2)
    program.read(tail, 3)
    program.read(ctx_reg(ctx, model.CTX_FAULT_CAUSE), model.FAULT_NONE, 0xF)

    program.comment("RESET and ENABLE at once with no doorbell: RING_HEAD and RING_TAIL are 0, nothing is fetched")
    second.poison(1)
    second.poison(2)
    program.write(control, model.CONTROL_RESET)
    program.write(control, model.CONTROL_ENABLE)
    program.wait(EMPTY_WATCH)
    program.read(head, 0)
    program.read(tail, 0)
    check_clean(program, ctx, 0)

    program.comment("a ring of two entries at a third base, set up and rung right after a reset")
    third = Ring(program, rings["third"], 1)
    third.put(0, jobs[11].job)
    third.poison(1)
    model.program_disable(program, ctx, budget)
    program.write(control, model.CONTROL_RESET)
    program.write(base, rings["third"] & 0xFFFF_FF00)
    program.write(size, 1)
    program.write(control, model.CONTROL_ENABLE)
    model.program_doorbell(program, ctx, 1)
    model.program_wait_fence(program, ctx, 1, budget)
    check_pointers(program, ctx, third, 1)
    third.poison(0)
    third.put(1, jobs[12].job)
    model.program_doorbell(program, ctx, third.tail(2, 2))
    model.program_wait_fence(program, ctx, 2, budget)
    check_pointers(program, ctx, third, 2)
    third.poison(1)
    third.put(0, jobs[13].job)
    model.program_doorbell(program, ctx, third.tail(3, 3))
    model.program_wait_fence(program, ctx, 3, budget)
    check_pointers(program, ctx, third, 3)

    program.comment("stop and reset with RING_HEAD at 1, then ENABLE and a doorbell at once: the job at entry 0 runs")
    third.put(0, jobs[14].job)
    program.write(control, model.CONTROL_ENABLE | model.CONTROL_ABORT)
    program.poll(status, model.STATE_STOPPED, 3, budget)
    program.read(head, 1)
    program.write(control, model.CONTROL_RESET)
    program.write(control, model.CONTROL_ENABLE)
    model.program_doorbell(program, ctx, 1)
    model.program_wait_fence(program, ctx, 1, budget)
    check_pointers(program, ctx, third, 1)
    program.read(size, 1)
    program.read(base, rings["third"] & 0xFFFF_FF00)

    gen.finish(program, [context], {ctx: 1}, budget)
    check_clean(program, ctx, 1)
    context.add_expected(case.expect, 1)
    case.max_cycles = 20 * budget


SCENARIOS = {"ring_chase": scenario_ring_chase, "ring_sizes": scenario_ring_sizes,
             "ring_switch": scenario_ring_switch}
