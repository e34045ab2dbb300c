"""Top-level cases for read protocol errors, the miss counter and requests that meet in one cycle."""

from __future__ import annotations

import asw_model as model
from asw_model import ctx_reg
from cases_scatter import generator

IRQ_CONTEXTS = 0xFF
LOTS = 1 << 30
MISS_SETTLE = 40
# Miss counter preset of miss_count_saturate and its late jobs before and after all ones
SATURATE_PRESET = (1 << 32) - 3
SATURATE_FIRST = 2
SATURATE_LATER = 3
# Cycles from an ABORT access to the first cycle in which EVENT.STOPPED of an idle context reads as set.
# The specification places it four cycles after the stop, and when the stop rises is internal, so
# the value was found by reads at each cycle. STATUS reads STOPPED in the same cycle.
STOP_SETTLE = 6
# Cycles from a stray_b command on an idle B channel to the first cycle in which AXI_PROTOCOL reads as
# set. The chain through the engine is internal, so this was found the same way.
PROTOCOL_SETTLE = 5
STRAY_ID = 0x3F
# Cycles from the doorbell's access to the cfg_load of the job's first segment, for a lone deadline
# context at a fixed latency of 60 cycles, found by reads at each cycle
CFG_LOAD_AFTER_DOORBELL = 94


def by_role(contexts, role: str):
    return next(context for context in contexts if context.params.get("role") == role)


def surface_range(context) -> tuple[int, int]:
    return context.src_base, context.src_base + 4 * len(context.src_words) - 1


# RLAST that disagrees with the burst length


def scenario_rlast(case):
    """Reads of one context carry an early RLAST and those of another a missing one. The
    engine counts beats itself, so every job completes with the model's frame and only
    IRQ_STATUS.AXI_PROTOCOL shows the events, first masked and then with the interrupt."""
    gen = generator(case)
    program = case.program
    for context in case.contexts:
        context.job()
    early = by_role(case.contexts, "early")
    missing = by_role(case.contexts, "missing")
    for context, kind in ((early, "early"), (missing, "missing")):
        low, high = surface_range(context)
        case.config_extra.append(f"rlast_region {low:x} {high:x} {kind}")
        ring_end = context.ring_base + (1 << context.ring_log2) * model.DESC_BYTES - 1
        case.config_extra.append(f"rlast_region {context.ring_base:x} {ring_end:x} {kind}")
        if not context.zero_field:
            high = context.field_base + context.field_span - 1
            case.config_extra.append(f"rlast_region {context.field_base:x} {high:x} {kind}")
    first = [context for context in case.contexts if context is not missing]
    budget = case.budget()

    gen.prologue(program, case.variant)
    for context in case.contexts:
        model.program_context(program, context.setup())
    program.comment("doorbells of every context but the one with missing RLAST")
    for context in first:
        model.program_doorbell(program, context.ctx, 1)
    program.comment("early RLAST raises AXI_PROTOCOL with the interrupt masked")
    program.poll(model.REG_IRQ_STATUS, model.IRQ_AXI_PROTOCOL, model.IRQ_AXI_PROTOCOL, budget)
    for context in first:
        model.program_wait_fence(program, context.ctx, 1, budget)
    program.lines.append(f"rlast_faults 1 {LOTS}")
    program.read(model.REG_IRQ_STATUS, model.IRQ_AXI_PROTOCOL, 0x3FF)
    program.write(model.REG_IRQ_STATUS, model.IRQ_AXI_PROTOCOL)
    program.read(model.REG_IRQ_STATUS, 0, 0x3FF)

    program.comment("missing RLAST with the interrupt enabled")
    program.write(model.REG_IRQ_ENABLE, model.IRQ_AXI_PROTOCOL)
    model.program_doorbell(program, missing.ctx, 1)
    program.wait_irq(budget)
    program.read(model.REG_IRQ_STATUS, model.IRQ_AXI_PROTOCOL, 0x3FF)
    model.program_wait_fence(program, missing.ctx, 1, budget)
    program.lines.append(f"rlast_faults 2 {LOTS}")
    program.write(model.REG_IRQ_STATUS, model.IRQ_AXI_PROTOCOL)
    program.read(model.REG_IRQ_STATUS, 0, 0x3FF)

    gen.finish(program, case.contexts, {context.ctx: 1 for context in case.contexts}, budget)
    for context in case.contexts:
        program.read(ctx_reg(context.ctx, model.CTX_EVENT), 0, model.EVENT_FAULT | model.EVENT_STOPPED)
        context.add_expected(case.expect, 1)
        case.strip_checked.add(context.ctx)
    case.max_cycles = 4 * budget


# Miss counter


def scenario_miss_count(case):
    """A deadline scatter context whose every row is late, beside an on-time deadline context and a
    best-effort one. MISS_COUNT counts each late row, EVENT.MISS is set again by the misses after
    its W1C, and the summary interrupt follows the event."""
    program = case.program
    contexts = case.scatter_setup()
    late = case.scatter_by_role("late")
    for context in contexts:
        case.scatter_jobs(context)
    rows = late.rows
    jobs = len(late.runs)
    assert all(run.job.deadline == 1 for run in late.runs)
    budget = case.scatter_budget()
    others = [context for context in contexts if context is not late]

    program.comment("the late context raises the interrupt through its MISS event")
    generator(case).prologue(program, case.variant, 1 << late.ctx)
    for context in contexts:
        setup = context.setup()
        if context is late:
            setup.event_enable = model.EVENT_MISS
        model.program_context(program, setup)
    for context in others:
        model.program_doorbell(program, context.ctx, len(context.descriptors))
    model.program_doorbell(program, late.ctx, 1)

    program.comment("first miss, then a W1C while the later rows are still to come")
    program.wait_irq(budget)
    program.read(model.REG_IRQ_STATUS, 1 << late.ctx, 0x3FF)
    program.write(ctx_reg(late.ctx, model.CTX_EVENT), model.EVENT_MISS)
    model.program_wait_fence(program, late.ctx, 1, budget)
    program.comment("the last row's miss is reported 9 cycles after its completion, which may follow the fence")
    program.wait(MISS_SETTLE)
    program.read(ctx_reg(late.ctx, model.CTX_MISS_COUNT), rows)
    program.read(ctx_reg(late.ctx, model.CTX_EVENT), model.EVENT_MISS, 0xF)
    program.read(model.REG_IRQ_STATUS, 1 << late.ctx, 0x3FF)
    program.write(ctx_reg(late.ctx, model.CTX_EVENT), model.EVENT_MISS)
    program.read(ctx_reg(late.ctx, model.CTX_EVENT), 0, 0xF)
    program.read(model.REG_IRQ_STATUS, 0, 0x3FF)

    program.comment(f"the other {jobs - 1} jobs, timed for the miss rate")
    program.perf_start()
    model.program_doorbell(program, late.ctx, jobs)
    model.program_wait_fence(program, late.ctx, jobs, budget)
    program.perf_stop(f"{case.name}_misses", rows * (jobs - 1))
    program.wait(MISS_SETTLE)
    program.read(ctx_reg(late.ctx, model.CTX_MISS_COUNT), rows * jobs)
    program.read(ctx_reg(late.ctx, model.CTX_EVENT), model.EVENT_MISS, 0xF)
    program.read(model.REG_IRQ_STATUS, 1 << late.ctx, 0x3FF)
    program.wait(200)
    program.read(ctx_reg(late.ctx, model.CTX_MISS_COUNT), rows * jobs)

    case.scatter_finish(others, budget)
    model.program_wait_idle(program, budget)

    program.comment("a context reset clears the counter and the event")
    program.write(ctx_reg(late.ctx, model.CTX_CONTROL), 0)
    program.poll(ctx_reg(late.ctx, model.CTX_STATUS), model.STATE_IDLE, 0x103, 2000)
    program.write(ctx_reg(late.ctx, model.CTX_CONTROL), model.CONTROL_RESET)
    program.read(ctx_reg(late.ctx, model.CTX_MISS_COUNT), 0)
    program.read(ctx_reg(late.ctx, model.CTX_EVENT), 0, 0xF)
    program.read(model.REG_IRQ_STATUS, 0, 0x3FF)
    case.scatter_close(contexts)
    case.max_cycles = 3 * budget


def scenario_miss_saturate(case):
    """A deadline scatter context of five late one-row jobs whose counter the testbench presets to
    2^32 - 3. The first two misses reach 0xFFFF_FFFF, and the last three leave it there while each
    sets EVENT.MISS again and raises the summary interrupt after a W1C."""
    program = case.program
    contexts = case.scatter_setup()
    late = case.scatter_by_role("late")
    case.scatter_jobs(late)
    assert late.rows == 1 and len(late.runs) == SATURATE_FIRST + SATURATE_LATER
    assert all(run.job.deadline == 1 for run in late.runs)
    budget = case.scatter_budget()
    count = ctx_reg(late.ctx, model.CTX_MISS_COUNT)
    event = ctx_reg(late.ctx, model.CTX_EVENT)
    summary = 1 << late.ctx

    generator(case).prologue(program, case.variant, summary)
    setup = late.setup()
    setup.event_enable = model.EVENT_MISS
    model.program_context(program, setup)
    program.comment("preset after the set-up, whose context reset clears the counter")
    program.miss_preset(late.ctx, SATURATE_PRESET)
    program.read(count, SATURATE_PRESET)
    program.read(event, 0, 0xF)

    program.comment("two misses reach all ones")
    model.program_doorbell(program, late.ctx, SATURATE_FIRST)
    program.wait_irq(budget)
    model.program_wait_fence(program, late.ctx, SATURATE_FIRST, budget)
    program.wait(MISS_SETTLE)
    program.read(count, 0xFFFF_FFFF)
    program.read(event, model.EVENT_MISS, 0xF)
    program.read(model.REG_IRQ_STATUS, summary, 0x3FF)
    program.write(event, model.EVENT_MISS)
    program.read(event, 0, 0xF)
    program.read(model.REG_IRQ_STATUS, 0, 0x3FF)

    program.comment("three more misses hold the count and set the event again")
    model.program_doorbell(program, late.ctx, len(late.runs))
    program.wait_irq(budget)
    model.program_wait_fence(program, late.ctx, len(late.runs), budget)
    program.wait(MISS_SETTLE)
    program.read(count, 0xFFFF_FFFF)
    program.read(event, model.EVENT_MISS, 0xF)
    program.read(model.REG_IRQ_STATUS, summary, 0x3FF)
    program.wait(200)
    program.read(count, 0xFFFF_FFFF)
    model.program_wait_idle(program, budget)
    program.read(ctx_reg(late.ctx, model.CTX_FAULT_CAUSE), model.FAULT_NONE, 0xF)

    program.comment("a context reset clears the saturated counter and the event")
    program.write(ctx_reg(late.ctx, model.CTX_CONTROL), 0)
    program.poll(ctx_reg(late.ctx, model.CTX_STATUS), model.STATE_IDLE, 0x103, 2000)
    program.write(ctx_reg(late.ctx, model.CTX_CONTROL), model.CONTROL_RESET)
    program.read(count, 0)
    program.read(event, 0, 0xF)
    program.read(model.REG_IRQ_STATUS, 0, 0x3FF)
    case.scatter_close(contexts)
    case.max_cycles = 3 * budget


# Register requests that meet in one cycle


class Timeline:
    """APB commands placed at absolute cycles. A write is placed by its access phase and a read by
    its setup phase, because a write takes effect at the end of its access cycle and a read returns
    the value held in its setup cycle."""

    def __init__(self, program: model.Program):
        self.program = program
        self.events: list[tuple[int, str, tuple]] = []

    def write_access(self, cycle: int, address: int, data: int, error: bool = False):
        self.events.append((cycle - 1, "write_err" if error else "write", (address, data)))

    def read_setup(self, cycle: int, address: int, expect: int, mask: int):
        self.events.append((cycle, "read", (address, expect, mask)))

    def stray_b(self, cycle: int, axi_id: int):
        """A B response queued in the memory model in the given cycle, which takes no APB time."""
        self.events.append((cycle, "stray_b", (axi_id,)))

    def emit(self):
        program = self.program
        issue = program.cycle
        for cycle, kind, args in sorted(self.events, key=lambda event: event[0]):
            assert cycle >= issue, f"command at {cycle} overlaps the one before, free from {issue}"
            program.wait_until(cycle)
            getattr(program, kind)(*args)
            issue = program.cycle
        self.events = []


def commit(timeline: Timeline, ctx: int, access: int, enable: bool = False):
    control = model.CONTROL_COMMIT | (model.CONTROL_ENABLE if enable else 0)
    timeline.write_access(access, ctx_reg(ctx, model.CTX_CONTROL), control)


def pending(timeline: Timeline, ctx: int, setup: int, flag: bool):
    flag_value = model.STATUS_COMMIT_PENDING if flag else 0
    timeline.read_setup(setup, ctx_reg(ctx, model.CTX_STATUS), flag_value, model.STATUS_COMMIT_PENDING)


def ring_read_enable_off(window: model.Window) -> int:
    return (window.base >> 32) & 0xFF | (window.write << 17)


def scenario_meet_commit(case):
    """Register accesses placed on the exact cycles at which the specification says they meet the
    commit wait, and control writes that set RESET or ABORT together with other bits."""
    gen = generator(case)
    program = case.program
    wait = model.COMMIT_WAIT_CYCLES
    roles = {context.params["role"]: context for context in case.contexts}
    busy, loaded, kept, taken, stored = (roles[name] for name in ("busy", "loaded", "kept", "taken", "stored"))
    quiet = case.params["quiet_contexts"]
    for context in case.contexts:
        context.job()
    taken.untouched = True
    taken.runs[0].writes_output = False
    budget = case.budget()

    gen.prologue(program, case.variant)
    for context in (busy, kept, taken, stored):
        model.program_context(program, context.setup())
    program.comment(f"context {loaded.ctx} starts without windows, its shadow windows wait for a commit")
    setup = loaded.setup()
    setup.windows = []
    model.program_context(program, setup)
    model.program_windows(program, loaded.ctx, loaded.windows)

    timeline = Timeline(program)
    start = program.cycle + 20
    one, two, three = quiet

    # The wait ends on the 1,024th cycle after the COMMIT access
    commit(timeline, one, start + 1)
    pending(timeline, one, start + 1 + wait, True)
    commit(timeline, two, start + 3)
    pending(timeline, two, start + 3 + wait + 1, False)

    # A second COMMIT during the wait does not restart it
    commit(timeline, three, start + 11)
    commit(timeline, three, start + 411)
    pending(timeline, three, start + 11 + wait - 1, True)
    pending(timeline, three, start + 11 + wait + 1, False)

    # A COMMIT in the cycle in which the wait ends is kept, and its own wait follows
    end = start + 1101 + wait
    commit(timeline, one, start + 1101)
    commit(timeline, one, end)
    pending(timeline, one, end + 2, True)
    pending(timeline, one, end + wait - 1, True)
    pending(timeline, one, end + wait + 1, False)

    # The load at the end of the wait brings the windows, the COMMIT in that cycle changes nothing
    commit(timeline, loaded.ctx, start + 31, enable=True)
    commit(timeline, loaded.ctx, start + 31 + wait, enable=True)
    timeline.write_access(start + 31 + wait + 12, ctx_reg(loaded.ctx, model.CTX_RING_TAIL), 1)

    # A shadow write in the load cycle stays in the shadow copy, one cycle earlier it is loaded
    ring_window_hi = ctx_reg(kept.ctx, model.CTX_WINDOW + 0x4)
    commit(timeline, kept.ctx, start + 41, enable=True)
    timeline.write_access(start + 41 + wait, ring_window_hi, ring_read_enable_off(kept.windows[0]))
    timeline.write_access(start + 41 + wait + 12, ctx_reg(kept.ctx, model.CTX_RING_TAIL), 1)
    ring_window_hi_taken = ctx_reg(taken.ctx, model.CTX_WINDOW + 0x4)
    commit(timeline, taken.ctx, start + 51, enable=True)
    timeline.write_access(start + 51 + wait - 1, ring_window_hi_taken, ring_read_enable_off(taken.windows[0]))
    timeline.write_access(start + 51 + wait + 12, ctx_reg(taken.ctx, model.CTX_RING_TAIL), 1)

    # RESET with ABORT while the context runs is refused whole
    timeline.write_access(start + 61, ctx_reg(busy.ctx, model.CTX_RING_TAIL), 1)
    everything = model.CONTROL_ENABLE | model.CONTROL_ABORT | model.CONTROL_RESET | model.CONTROL_COMMIT
    timeline.write_access(start + 101, ctx_reg(busy.ctx, model.CTX_CONTROL), everything, error=True)
    timeline.read_setup(start + 103, ctx_reg(busy.ctx, model.CTX_STATUS), model.STATE_RUN, 0x13)
    timeline.emit()

    program.comment(f"context {loaded.ctx} runs with the windows of the first commit")
    program.comment(f"context {kept.ctx} runs with its old ring window, the new one is only in the shadow copy")
    for context in (busy, loaded, kept):
        model.program_wait_fence(program, context.ctx, 1, budget)
    program.read(ring_window_hi, ring_read_enable_off(kept.windows[0]))
    program.read(ctx_reg(kept.ctx, model.CTX_STATUS), 0, model.STATUS_COMMIT_PENDING)
    program.read(ctx_reg(loaded.ctx, model.CTX_STATUS), 0, model.STATUS_COMMIT_PENDING)

    program.comment(f"context {taken.ctx} loaded the write made one cycle before the load, so its fetch faults")
    program.poll(ctx_reg(taken.ctx, model.CTX_STATUS), model.STATE_STOPPED, 3, 20_000)
    program.read(ctx_reg(taken.ctx, model.CTX_FAULT_CAUSE), model.FAULT_WINDOW_RD, 0xF)
    program.read(ctx_reg(taken.ctx, model.CTX_FAULT_ADDR_LO), taken.ring_base & 0xFFFF_FFFF)
    program.read(ctx_reg(taken.ctx, model.CTX_RING_HEAD), 0)
    program.read(ctx_reg(taken.ctx, model.CTX_FENCE), 0)

    program.comment(f"context {stored.ctx}: RESET with every other bit, ABORT in STOPPED, a doorbell while stopped")
    control = ctx_reg(stored.ctx, model.CTX_CONTROL)
    status = ctx_reg(stored.ctx, model.CTX_STATUS)
    event = ctx_reg(stored.ctx, model.CTX_EVENT)
    tail = ctx_reg(stored.ctx, model.CTX_RING_TAIL)
    head = ctx_reg(stored.ctx, model.CTX_RING_HEAD)
    program.write(control, model.CONTROL_ABORT)
    program.poll(status, model.STATE_STOPPED, 3, 2000)
    program.read(event, model.EVENT_STOPPED, 0xF)
    program.write(event, model.EVENT_STOPPED)
    program.write(control, model.CONTROL_ABORT | model.CONTROL_ENABLE)
    program.wait(50)
    program.read(event, 0, 0xF)
    program.read(status, model.STATE_STOPPED, 0x113)
    program.write(tail, 1)
    program.wait(500)
    program.read(tail, 1)
    program.read(head, 0)
    program.read(status, model.STATE_STOPPED, 0x113)
    program.write(control, everything)
    program.read(control, 0, 0xF)
    program.read(status, model.STATE_IDLE, 0x113)
    program.read(tail, 0)
    program.read(event, 0, 0xF)
    program.wait(50)
    program.read(status, model.STATE_IDLE, 0x113)
    program.read(event, 0, 0xF)

    program.comment("a doorbell after RESET waits for ENABLE")
    program.write(tail, 1)
    program.wait(500)
    program.read(head, 0)
    program.read(ctx_reg(stored.ctx, model.CTX_FENCE), 0)
    program.write(control, model.CONTROL_ENABLE)
    model.program_wait_fence(program, stored.ctx, 1, budget)

    runners = (busy, loaded, kept, stored)
    gen.finish(program, list(runners), {context.ctx: 1 for context in runners}, budget)
    for context in runners:
        program.read(ctx_reg(context.ctx, model.CTX_EVENT), 0, model.EVENT_FAULT | model.EVENT_STOPPED)
    for context in case.contexts:
        context.add_expected(case.expect, None if context is taken else 1)
        if context is not taken:
            case.strip_checked.add(context.ctx)
    case.max_cycles = 4 * budget


def stop_event_meetings(case, timeline: Timeline, start: int, quiet: list[int]):
    """ABORT of an idle context sets EVENT.STOPPED a fixed number of cycles after the ABORT access.
    One context pins that cycle from each side, one clears the bit with a W1C in the cycle that
    sets it, and one clears it a cycle later."""
    before, meet, after, seen = quiet[:4]
    abort = model.CONTROL_ABORT
    stopped = model.EVENT_STOPPED
    settle = STOP_SETTLE
    for index, ctx in enumerate((before, meet, after, seen)):
        access = start + 20 * index
        timeline.write_access(access, ctx_reg(ctx, model.CTX_CONTROL), abort)
        event = ctx_reg(ctx, model.CTX_EVENT)
        status = ctx_reg(ctx, model.CTX_STATUS)
        if ctx == before:
            timeline.read_setup(access + settle - 1, event, 0, stopped)
            timeline.read_setup(access + settle + 2, status, model.STATE_STOPPED, 3)
        elif ctx == meet:
            timeline.write_access(access + settle - 1, event, stopped)
            timeline.read_setup(access + settle, event, stopped, stopped)
            timeline.read_setup(access + settle + 4, event, stopped, stopped)
        elif ctx == after:
            timeline.write_access(access + settle, event, stopped)
            timeline.read_setup(access + settle + 2, event, 0, stopped)
        else:
            timeline.read_setup(access + settle - 2, status, model.STATE_STOPPING, 3)
            timeline.read_setup(access + settle, event, stopped, stopped)
            timeline.read_setup(access + settle + 2, status, model.STATE_STOPPED, 3)


def protocol_event_meetings(timeline: Timeline, start: int):
    """The same for IRQ_STATUS.AXI_PROTOCOL, set by a B response for an ID with no write outstanding."""
    settle = PROTOCOL_SETTLE
    bit = model.IRQ_AXI_PROTOCOL
    irq = model.REG_IRQ_STATUS
    for index in range(4):
        stray = start + 40 * index
        timeline.stray_b(stray, STRAY_ID)
        if index == 0:
            timeline.read_setup(stray + settle - 1, irq, 0, bit)
        elif index == 1:
            timeline.read_setup(stray + settle, irq, bit, bit)
        elif index == 2:
            timeline.write_access(stray + settle - 1, irq, bit)
            timeline.read_setup(stray + settle, irq, bit, bit)
        else:
            timeline.write_access(stray + settle, irq, bit)
            timeline.read_setup(stray + settle + 2, irq, 0, bit)
        timeline.write_access(stray + 30, irq, bit)


def scenario_stop_cycle(case):
    """The command chapter has an idle context become STOPPED and set EVENT.STOPPED in one cycle.
    Each context reads one of the two in the cycle before, or the cycle of, the event's first
    sighting."""
    program = case.program
    generator(case).prologue(program, case.variant)
    timeline = Timeline(program)
    start = program.cycle + 20
    settle = STOP_SETTLE
    stopped = model.EVENT_STOPPED
    checks = (
        (model.CTX_EVENT, settle - 1, 0, stopped),
        (model.CTX_EVENT, settle, stopped, stopped),
        (model.CTX_STATUS, settle, model.STATE_STOPPED, 3),
        (model.CTX_STATUS, settle - 1, model.STATE_STOPPING, 3),
    )
    for index, (ctx, (offset, cycle, expect, mask)) in enumerate(zip(case.params["quiet_contexts"], checks)):
        access = start + 20 * index
        timeline.write_access(access, ctx_reg(ctx, model.CTX_CONTROL), model.CONTROL_ABORT)
        timeline.read_setup(access + cycle, ctx_reg(ctx, offset), expect, mask)
    timeline.emit()
    for ctx in case.params["quiet_contexts"]:
        program.write(ctx_reg(ctx, model.CTX_CONTROL), model.CONTROL_RESET)
        program.read(ctx_reg(ctx, model.CTX_STATUS), model.STATE_IDLE, 0x113)
    case.max_cycles = program.cycle + 1000


def commit_during_stop(case, timeline: Timeline, start: int, waits: int, resets: int):
    """ABORT while a commit is pending: the wait goes on and loads at its end, unless a RESET of
    the stopped context loads the active copy and clears the flag first."""
    wait = model.COMMIT_WAIT_CYCLES
    flag = model.STATUS_COMMIT_PENDING
    commit(timeline, waits, start)
    timeline.write_access(start + 100, ctx_reg(waits, model.CTX_CONTROL), model.CONTROL_ABORT)
    timeline.read_setup(start + 200, ctx_reg(waits, model.CTX_STATUS), flag | model.STATE_STOPPED, 0x13)
    pending(timeline, waits, start + wait - 1, True)
    pending(timeline, waits, start + wait + 1, False)
    commit(timeline, resets, start + 20)
    timeline.write_access(start + 120, ctx_reg(resets, model.CTX_CONTROL), model.CONTROL_ABORT)
    timeline.read_setup(start + 220, ctx_reg(resets, model.CTX_STATUS), flag | model.STATE_STOPPED, 0x13)
    timeline.write_access(start + 301, ctx_reg(resets, model.CTX_CONTROL), model.CONTROL_RESET)
    timeline.read_setup(start + 302, ctx_reg(resets, model.CTX_STATUS), model.STATE_IDLE, 0x13)
    pending(timeline, resets, start + 20 + wait, False)


def scenario_meet_abort(case):
    """EVENT.STOPPED and IRQ_STATUS.AXI_PROTOCOL against a W1C in the cycle that sets them, ABORT
    while a commit is pending, while the descriptor read is in flight and while the fence write is."""
    gen = generator(case)
    program = case.program
    quiet = case.params["quiet_contexts"]
    runner, = case.contexts
    runner.job()
    budget = case.budget()

    gen.prologue(program, case.variant)
    program.comment("ABORT of idle contexts against W1C writes of EVENT.STOPPED, ABORT with a commit pending")
    timeline = Timeline(program)
    start = program.cycle + 20
    stop_event_meetings(case, timeline, start, quiet)
    commit_during_stop(case, timeline, start + 100, quiet[4], quiet[5])
    protocol_event_meetings(timeline, start + 1300)
    timeline.emit()
    program.read(model.REG_IRQ_STATUS, 0, 0x3FF)
    for ctx in quiet:
        program.write(ctx_reg(ctx, model.CTX_CONTROL), model.CONTROL_RESET)
        program.read(ctx_reg(ctx, model.CTX_STATUS), model.STATE_IDLE, 0x113)
        program.read(ctx_reg(ctx, model.CTX_EVENT), 0, 0xF)

    ctx = runner.ctx
    status = ctx_reg(ctx, model.CTX_STATUS)
    latency = case.params["memory"]["fixed_latency"]
    program.comment(f"ABORT while the descriptor read waits {latency} cycles for its data")
    model.program_context(program, runner.setup())
    model.program_doorbell(program, ctx, 1)
    program.wait(latency // 3)
    program.write(ctx_reg(ctx, model.CTX_CONTROL), model.CONTROL_ABORT | model.CONTROL_ENABLE)
    program.read(status, model.STATE_STOPPING, 3)
    program.poll(status, model.STATE_STOPPED, 0x103, 4 * latency)
    program.read(ctx_reg(ctx, model.CTX_RING_HEAD), 0)
    program.read(ctx_reg(ctx, model.CTX_FENCE), 0)
    program.read(ctx_reg(ctx, model.CTX_EVENT), model.EVENT_STOPPED, 0xF)
    program.read(ctx_reg(ctx, model.CTX_FAULT_CAUSE), model.FAULT_NONE, 0xF)

    program.comment("the same descriptor again, aborted once its fence write has been issued")
    program.write(ctx_reg(ctx, model.CTX_CONTROL), model.CONTROL_RESET)
    program.write(ctx_reg(ctx, model.CTX_CONTROL), model.CONTROL_ENABLE)
    model.program_doorbell(program, ctx, 1)
    model.program_wait_fence(program, ctx, 1, budget)
    program.write(ctx_reg(ctx, model.CTX_CONTROL), model.CONTROL_ABORT | model.CONTROL_ENABLE)
    program.poll(status, model.STATE_STOPPED, 0x103, 4 * latency)
    program.comment("the write was acknowledged after the stop, so EVENT.FENCE stays clear")
    program.read(ctx_reg(ctx, model.CTX_EVENT), model.EVENT_STOPPED, 0xF)
    program.read(ctx_reg(ctx, model.CTX_FENCE), 1)
    program.read(ctx_reg(ctx, model.CTX_RING_HEAD), 1)
    program.read(model.REG_IRQ_STATUS, 0, 0x3FF)
    model.program_wait_idle(program, budget)

    # The fence value may or may not have reached memory
    runner.add_expected(case.expect, None)
    case.strip_checked.add(ctx)
    case.max_cycles = 4 * budget


def scenario_meet_doorbell(case):
    """Each context gets a second doorbell a few cycles after its first, on cycles swept across
    the contexts around the fetch that the first one starts. Every job runs once."""
    gen = generator(case)
    program = case.program
    for context in case.contexts:
        context.job(first_row=0, rows=context.height // 2)
        context.job(first_row=context.height // 2, rows=context.height // 2)
    budget = case.budget()
    gen.prologue(program, case.variant)
    for context in case.contexts:
        model.program_context(program, context.setup())
    timeline = Timeline(program)
    start = program.cycle + 20
    for index, context in enumerate(case.contexts):
        first = start + 100 * index
        timeline.write_access(first, ctx_reg(context.ctx, model.CTX_RING_TAIL), 1)
        timeline.write_access(first + 2 + index, ctx_reg(context.ctx, model.CTX_RING_TAIL), 2)
    timeline.emit()
    gen.finish(program, case.contexts, {context.ctx: 2 for context in case.contexts}, budget)
    for context in case.contexts:
        program.read(ctx_reg(context.ctx, model.CTX_RING_HEAD), 2)
        context.add_expected(case.expect, 2)
        case.strip_checked.add(context.ctx)
    case.max_cycles = 3 * budget


def at(program: model.Program, cycle: int):
    """Idles until an absolute cycle, which makes the program time known again after a poll."""
    program.lines.append(f"at {cycle}")
    program.cycle = cycle


def scenario_meet_cfg_load(case):
    """A lone deadline context runs one-strip warp jobs, each over its own band of rows, at a fixed
    latency, so the segment start's cfg_load falls a fixed number of cycles after the doorbell. Two
    runs pin that cycle with reads of the commit flag, and the others place a COMMIT or a shadow
    write of the homography in it, in the cycle before it, or end a commit wait in it."""
    gen = generator(case)
    program = case.program
    context, = case.contexts
    ctx = context.ctx
    rows = context.strip_rows
    load = CFG_LOAD_AFTER_DOORBELL
    wait = model.COMMIT_WAIT_CYCLES
    status = ctx_reg(ctx, model.CTX_STATUS)
    flag = model.STATUS_COMMIT_PENDING
    poses = {name: gen.make_pose(spec, case.rng, context.width, rows)
             for name, spec in case.params["poses"].items()}
    first = context.homography
    spacing = case.params["run_spacing"]

    def band(run: int, homography):
        context.job(homography=homography, first_row=run * rows, rows=rows)

    band(0, first)
    band(1, first)
    band(2, first)
    band(3, poses["loaded"])
    band(4, poses["wait_end"])
    band(5, poses["before_write"])
    budget = case.budget()

    gen.prologue(program, case.variant)
    model.program_context(program, context.setup())
    base = program.cycle + 20

    def run_start(run: int) -> int:
        at(program, base + spacing * run)
        return base + spacing * run + 200

    def doorbell(timeline: Timeline, run: int, access: int):
        timeline.write_access(access, ctx_reg(ctx, model.CTX_RING_TAIL), run + 1)

    def commit_at(timeline: Timeline, access: int):
        commit(timeline, ctx, access, enable=True)

    def finish_run(run: int):
        model.program_wait_fence(program, ctx, run + 1, spacing // 2)

    program.comment(f"runs 0 and 1: a pending commit is loaded {load} cycles after the doorbell's access")
    for run, (offset, expect) in enumerate(((load, flag), (load + 1, 0))):
        start = run_start(run)
        timeline = Timeline(program)
        commit_at(timeline, start)
        doorbell(timeline, run, start + 20)
        timeline.read_setup(start + 20 + offset, status, expect, flag)
        timeline.emit()
        finish_run(run)

    program.comment("run 2: COMMIT in the cfg_load cycle is not loaded, and starts its own wait")
    start = run_start(2)
    model.program_homography(program, ctx, poses["loaded"])
    timeline = Timeline(program)
    doorbell(timeline, 2, start + 20)
    commit_at(timeline, start + 20 + load)
    pending(timeline, ctx, start + 20 + load + 2, True)
    pending(timeline, ctx, start + 20 + load + wait - 1, True)
    pending(timeline, ctx, start + 20 + load + wait + 1, False)
    timeline.emit()
    finish_run(2)

    program.comment("run 3: the new pose is active now, and was written before the wait ended")
    start = run_start(3)
    timeline = Timeline(program)
    doorbell(timeline, 3, start + 20)
    pending(timeline, ctx, start + 20 + load + 1, False)
    timeline.emit()
    finish_run(3)

    program.comment("run 4: a commit wait that ends in the cfg_load cycle gives one load")
    start = run_start(4)
    model.program_homography(program, ctx, poses["wait_end"])
    timeline = Timeline(program)
    commit_at(timeline, start)
    doorbell(timeline, 4, start + wait - load)
    pending(timeline, ctx, start + wait - 1, True)
    pending(timeline, ctx, start + wait + 1, False)
    timeline.emit()
    finish_run(4)

    program.comment("run 5: a shadow write in the cfg_load cycle waits for the next COMMIT")
    start = run_start(5)
    model.program_homography(program, ctx, poses["before_write"])
    later = poses["later"][0]
    h00 = ctx_reg(ctx, model.CTX_HOMOGRAPHY)
    timeline = Timeline(program)
    commit_at(timeline, start)
    doorbell(timeline, 5, start + 20)
    timeline.write_access(start + 20 + load, h00, later)
    pending(timeline, ctx, start + 20 + load + 1, False)
    timeline.emit()
    finish_run(5)
    program.read(h00, later)
    program.read(status, 0, flag)

    gen.finish(program, [context], {ctx: len(context.runs)}, budget)
    context.add_expected(case.expect, len(context.runs))
    case.strip_checked.add(ctx)
    case.max_cycles = base + spacing * len(context.runs) + 2 * budget


SCENARIOS = {"rlast": scenario_rlast, "miss_count": scenario_miss_count, "miss_saturate": scenario_miss_saturate,
             "meet_commit": scenario_meet_commit,
             "meet_abort": scenario_meet_abort, "meet_doorbell": scenario_meet_doorbell,
             "meet_cfg_load": scenario_meet_cfg_load, "stop_cycle": scenario_stop_cycle}
