"""Aborts around a give-up beside an eye, and pyramid give-ups between the writes of a strip."""

from __future__ import annotations

import dataclasses

import asw_model as model
import cases_flow
import cases_flow_order
from asw_model import ctx_reg
from cases_soak import at, check_contexts_done

EYE, STALLED, WAITING = 0, 1, 2

# Jobs of each unit, as in the give-up cases of the test plan. The scatter contexts first run a
# flow job whose field their scatter job reads. anchor is the stalled context's first access on
# the unit's own read stream, which must come within anchor_limit of its doorbell, and the
# bucket of rate 0 is committed hold cycles after it.
UNITS = {
    "warp": {"stream": 1, "hold": 200, "anchor_limit": 3_000,
             "stalled": [{"kind": "warp", "frame": [512, 64], "strip_rows": 64}],
             "waiting": [{"kind": "warp", "frame": [128, 128], "strip_rows": 16}]},
    "pyramid": {"stream": 4, "hold": 300, "anchor_limit": 3_000,
                "stalled": [{"kind": "pyramid", "frame": [256, 128], "scene": {"kind": "noise"}}],
                "waiting": [{"kind": "pyramid", "frame": [64, 64], "last_level": 1, "scene": {"kind": "noise"}}]},
    "flow": {"stream": 5, "hold": 300, "anchor_limit": 3_000,
             "stalled": [{"kind": "flow", "frame": [256, 128], "top_level": 2,
                          "scene": {"kind": "texture", "shift": [-2.4, 3.1]}}],
             "waiting": [{"kind": "flow", "frame": [256, 128], "top_level": 2,
                          "scene": {"kind": "texture", "shift": [2.2, -1.3]}}]},
    "scatter": {"stream": 3, "hold": 200, "anchor_limit": 60_000,
                "stalled": [{"kind": "flow", "frame": [256, 128], "top_level": 1,
                             "scene": {"kind": "texture", "shift": [3.1, -2.4]}},
                            {"kind": "scatter", "source": 0, "phase": 128, "wait": True, "wait_value": 1}],
                "waiting": [{"kind": "flow", "frame": [128, 128], "top_level": 1,
                             "scene": {"kind": "texture", "shift": [-1.7, 2.6]}},
                            {"kind": "scatter", "source": 0, "phase": 192, "wait": True, "wait_value": 1}]},
}

# Rows of the blocking term that bound a stop, as (N, C): each unit's longest segment, the
# scatter's last row of a job, and on the warp unit of ASW_MV the stream strip
STOP_ROWS = {
    "warp": (model.WARP_STRIP_BURSTS, model.WARP_STRIP_CYCLES),
    "stream": (780, 8_640),
    "pyramid": (1_120, 13_000),
    "flow": (211, 7_000),
    "scatter": (93, 5_100),
    "depth": (273, 2_200),
}
TIMINGS = ("before", "during", "after", "redo")
# The waiting context's descriptor read takes at least the least latency, so an abort this soon
# after its doorbell lands before it can be a candidate, and no give-up rises without one
BEFORE_DELAY = 60
# The stalled context's redo holds the unit alone once the waiting job's fence is seen
REDO_DELAY = 600
# STOPPED follows four cycles after the drain, and the poll reads every two accesses
STOP_RULE_CYCLES = 4
POLL_SLACK = 4 * model.APB_CYCLES
BEATS_PER_BURST = 8
EYE_FRAME = (128, 64)
EYE_STRIP_ROWS = 16
# Slack of each return to known time with at, for the APB accesses after the bounded wait
AT_SLACK = 60


class EyeContext(cases_flow_order.OrderContext):
    """The eye: one plain warp frame of its own, rung again each eye frame with new deadlines."""

    def place_inputs(self, spec: dict) -> dict:
        return self.inputs[0] if self.inputs else super().place_inputs(spec)

    def place_job(self, spec: dict, inputs: dict):
        return dataclasses.replace(self.jobs[0]) if self.jobs else super().place_job(spec, inputs)


def eye_plan(latency: int) -> dict:
    """Deadline offsets of an eye frame from its doorbell, as in dr1_blocking with one eye: the
    lead covers the descriptor fetch, the warp row of the blocking term and one strip allowance,
    and the strips are due one allowance apart."""
    width, height = EYE_FRAME
    allowance = width * EYE_STRIP_ROWS // 2 + 2 * latency + 200
    lead = latency + 100 + model.blocking_term(16, 16, latency) + allowance
    strips = -(-height // EYE_STRIP_ROWS)
    last = lead + (strips - 1) * allowance
    return {"allowance": allowance, "lead": lead, "last": last, "check": last + latency + 400}


def stop_bound(unit: str, latency: int, reads: int = model.MAX_READS, writes: int = model.MAX_WRITES,
               quota: int = model.MAX_WRITES) -> int:
    """Cycles from the ABORT write to STOPPED on a unit, as the scheduling chapter states them:
    the STOPPED rule, the unit's row of the blocking term served at quota, the same again for the
    work of another context ahead in the warp unit's in-order queues, and the transactions in
    flight at the context's quotas, within the worst latency and their own beats."""
    bursts, cycles = STOP_ROWS[unit]
    row = model.CHOICE_CYCLES + cycles + -(-bursts // quota) * latency
    ahead = row if unit in ("warp", "stream") else 0
    return STOP_RULE_CYCLES + row + ahead + latency + BEATS_PER_BURST * (reads + writes)


def abort_limit(case, unit: str) -> int:
    """The stop bound of the unit at the case's worst latency and the global limits, because
    the stalled context can be boosted when it is aborted, and the poll's own reads."""
    return stop_bound(unit, cases_flow_order.worst_latency(case)) + POLL_SLACK


def waiting_limit(case) -> int:
    """The waiting context's first access on the unit's stream after its doorbell: the give-up
    wait of the scheduling chapter and the margin."""
    return cases_flow_order.give_up_wait(case, case.params["unit"], 1) + cases_flow_order.give_up_margin(case)


def job_bound(job, latency: int) -> int:
    """Cycles of one job at half the specified rates with a few latencies a segment, as the eye
    chains count them: 2 pixels a clock for the warp and the pyramid, 16 clocks a block
    iteration for the flow and 6 clocks a scatter block."""
    import asw_scatter_model as scatter

    if isinstance(job, model.WarpJob):
        return job.width * job.height // 2 + 4 * latency * job.strips
    if isinstance(job, cases_flow.PyramidJob):
        return job.width * job.height // 2 + 3 * latency * job.segments()
    if isinstance(job, cases_flow.FlowJob):
        return 16 * job.block_iterations() + 4 * latency * job.segments()
    assert isinstance(job, scatter.ScatterJob)
    return job.rows * (6 * job.columns + 2 * latency) + 4 * latency


class Timeline:
    """Eye frames and the events of the scenario at known program cycles."""

    def __init__(self, case, contexts: dict):
        self.case = case
        self.program = case.program
        self.contexts = contexts
        self.eye = contexts[EYE]
        self.plan = eye_plan(cases_flow_order.worst_latency(case))
        self.frames: list[int] = []
        self.checked = 0
        self.events: list[tuple[str, int]] = []

    def note(self, kind: str):
        """Records an event at the current cycle, or at None once the time is unknown."""
        self.events.append((kind, self.program.cycle))

    def eye_frame(self, latest: int | None = None):
        """Rings the next eye frame. Where the program time is unknown, the deadlines count from
        latest, the last cycle at which the doorbell can fall, which only relaxes them."""
        frame = len(self.frames)
        self.check_eye()
        assert self.checked == frame, "an eye frame is rung before the one before it is checked"
        program = self.program
        doorbell = program.cycle if latest is None else latest
        assert doorbell is not None
        job = self.eye.jobs[frame]
        job.deadline = (doorbell + self.plan["lead"]) & model.TIME_MASK
        job.strip_interval = self.plan["allowance"]
        program.comment(f"eye frame {frame}, first strip due {self.plan['lead']} cycles after the doorbell, "
                        f"strips every {self.plan['allowance']}")
        self.frames.append(doorbell)
        self.note("eye")
        model.program_doorbell(program, EYE, frame + 1)

    def check_eye(self):
        """Checks every eye frame whose last strip is due by now, at a known cycle."""
        program = self.program
        while self.checked < len(self.frames):
            due = self.frames[self.checked] + self.plan["check"]
            if program.cycle is None or program.cycle < due:
                return
            program.comment(f"eye frame {self.checked} complete and on time")
            program.read(ctx_reg(EYE, model.CTX_FENCE), self.checked + 1)
            program.read(ctx_reg(EYE, model.CTX_MISS_COUNT), 0)
            program.frame(EYE)
            self.checked += 1

    def at(self, cycle: int):
        at(self.program, cycle)
        self.check_eye()


def first_access(program: model.Program, label: str, ctx: int, stream: int, limit: int):
    """The context's first read on the stream since latency_start, within limit; the wait ends
    with the read, or at the limit as an error."""
    program.lines.append(f"latency_check {label} {ctx} rd {stream} {limit} {limit}")
    program.advance(None)


def abort_and_reset(case, unit: str, contexts: dict, timeline: Timeline, latest: int):
    """ABORT of the stalled context, an eye frame that meets its drain, STOPPED within the
    case's limit, and a RESET that is taken. The bucket is switched off in the shadow copy
    first, so the reset's load frees the re-run. latest is the last cycle at which the ABORT
    can fall."""
    program = case.program
    cases_flow_order.step_bucket_shadow(case, contexts, None, STALLED, 0, 0, 0)
    limit = abort_limit(case, unit)
    program.comment(f"context {STALLED} aborted; STOPPED within {limit} cycles")
    program.lines.append(f"stop_limit {STALLED} {limit}")
    program.write(ctx_reg(STALLED, model.CTX_CONTROL), model.CONTROL_ENABLE | model.CONTROL_ABORT)
    timeline.eye_frame(latest + 4 * model.APB_CYCLES if program.cycle is None else None)
    program.poll(ctx_reg(STALLED, model.CTX_STATUS), model.STATE_STOPPED, 3, limit)
    program.read(ctx_reg(STALLED, model.CTX_STATUS), model.STATE_STOPPED, 0x103)
    program.read(ctx_reg(STALLED, model.CTX_FAULT_CAUSE), model.FAULT_NONE, 0xF)
    program.read(ctx_reg(STALLED, model.CTX_EVENT), model.EVENT_STOPPED, model.EVENT_FAULT | model.EVENT_STOPPED)
    program.write(ctx_reg(STALLED, model.CTX_CONTROL), model.CONTROL_RESET)
    program.read(ctx_reg(STALLED, model.CTX_STATUS), model.STATE_IDLE, 0x13)
    program.read(ctx_reg(STALLED, model.CTX_FENCE), 0)
    program.write(ctx_reg(STALLED, model.CTX_EVENT), 0xF)
    program.write(ctx_reg(STALLED, model.CTX_CONTROL), model.CONTROL_ENABLE)
    return limit


def scenario_abort_giveup(case):
    """A best-effort segment stalled by a bucket of rate 0, another best-effort context waiting
    for its unit and an eye's deadline frames on the warp unit; the stalled context is aborted
    before, during or just after its give-up or during its redo, then reset and run again."""
    import gen_case

    params = case.params
    unit, timing = params["unit"], params["timing"]
    setting = UNITS[unit]
    eye_frames = 3
    eye_spec = {"ctx": EYE, "class": "deadline", "quota": [32, 16], "ring_log2": 3,
                "jobs": [{"kind": "warp", "frame": list(EYE_FRAME), "strip_rows": EYE_STRIP_ROWS}] * eye_frames}
    contexts = {EYE: EyeContext(case, eye_spec)}
    for ctx, role in ((STALLED, "stalled"), (WAITING, "waiting")):
        spec = {"ctx": ctx, "weight": 1, "jobs": setting[role]}
        if role == "stalled":
            # Written twice, by the aborted run and the re-run
            spec["strip_check"] = False
        contexts[ctx] = cases_flow_order.OrderContext(case, spec)
    case.flow_contexts = list(contexts.values())
    program = case.program
    timeline = Timeline(case, contexts)
    case.abort_timeline = timeline
    stream = setting["stream"]
    scatter = unit == "scatter"
    budget = sum(context.budget() for context in contexts.values())

    gen_case.prologue(program, case.variant)
    for context in contexts.values():
        context.setup(program)

    # Stalled context's segment in progress
    program.comment(f"context {STALLED} runs its {unit} job")
    if scatter:
        model.program_doorbell(program, WAITING, 1)
    program.lines.append("latency_start")
    ring = program.cycle
    timeline.note("stalled_doorbell")
    model.program_doorbell(program, STALLED, len(contexts[STALLED].jobs))
    first_access(program, f"context{STALLED}_{unit}_read", STALLED, stream, setting["anchor_limit"])
    program.wait(setting["hold"])
    cases_flow_order.step_bucket(case, contexts, None, STALLED, 1, 0, 0)
    cases_flow_order.step_commit_wait(case, contexts, None, STALLED)
    known = ring + setting["anchor_limit"] + setting["hold"] + 12 * model.APB_CYCLES \
        + model.COMMIT_WAIT_CYCLES + 4 * model.APB_CYCLES + AT_SLACK
    if scatter:
        # The waiting context's flow job, whose field its scatter job reads
        model.program_wait_fence(program, WAITING, 1, setting["anchor_limit"])
        known += setting["anchor_limit"]
    timeline.at(known)
    timeline.note("stalled")

    # Eye frame beside the stall, then the waiting context
    timeline.eye_frame()
    timeline.at(timeline.frames[-1] + timeline.plan["check"])
    program.wait(1_100)
    program.comment(f"context {WAITING} rings its {unit} job and waits for the unit")
    program.lines.append("latency_start")
    doorbell = program.cycle
    timeline.note("waiting_doorbell")
    model.program_doorbell(program, WAITING, len(contexts[WAITING].jobs))
    wait_limit = waiting_limit(case)
    label = f"context{WAITING}_first_{unit}_read"

    # Latest cycle of the ABORT write
    shadow = 3 * model.APB_CYCLES
    if timing == "before":
        program.wait(BEFORE_DELAY)
        latest = program.cycle + shadow
    elif timing == "during":
        program.comment("abort placed just before the waiting context's first read in the after case")
        program.wait(params["abort_after_doorbell"])
        latest = program.cycle + shadow
    elif timing == "after":
        first_access(program, label, WAITING, stream, wait_limit)
        latest = doorbell + wait_limit + shadow
    else:
        first_access(program, label, WAITING, stream, wait_limit)
        # The waiting context's job on the unit, the scatter's flow job having run before
        done = job_bound(contexts[WAITING].jobs[-1], cases_flow_order.worst_latency(case))
        program.comment(f"context {WAITING} must finish within {done} cycles of its first read")
        model.program_wait_fence(program, WAITING, len(contexts[WAITING].jobs), done)
        program.comment("the redo of the stalled context holds the unit alone")
        program.wait(REDO_DELAY)
        latest = doorbell + wait_limit + done + REDO_DELAY + shadow
    timeline.note("abort")
    stop_limit = abort_and_reset(case, unit, contexts, timeline, latest)
    if timing in ("before", "during"):
        first_access(program, label, WAITING, stream, wait_limit)

    # Back to known time for the re-run and the last eye frame
    known = latest + 4 * model.APB_CYCLES + stop_limit + 12 * model.APB_CYCLES + AT_SLACK
    if timing in ("before", "during"):
        known = max(known, doorbell + wait_limit + AT_SLACK)
    timeline.at(max(known, timeline.frames[-1] + timeline.plan["check"]))
    program.comment(f"context {STALLED} runs again with its bucket off")
    model.program_doorbell(program, STALLED, len(contexts[STALLED].jobs))
    timeline.eye_frame()

    # Completion
    program.comment("completion")
    timeline.at(timeline.frames[-1] + timeline.plan["check"])
    for ctx, context in contexts.items():
        model.program_wait_fence(program, ctx, len(context.jobs), budget)
    model.program_wait_idle(program, budget)
    check_contexts_done(case, contexts.values())
    case.max_cycles = timeline.frames[-1] + 3 * budget


def scenario_pyramid_queued(case):
    """A best-effort pyramid job whose writes wait longer than GIVE_UP_CYCLES at a write quota
    of 1, beside a second best-effort pyramid job. Every wait fills the give-up count shortly
    before the response that frees the next write, so the give-up rises offset cycles before a
    strip's last write can go, and every word of both pyramids must equal the model."""
    import gen_case

    params = case.params
    contexts = {}
    for ctx, spec in ((STALLED, params["stalled"]), (WAITING, params["waiting"])):
        contexts[ctx] = cases_flow_order.OrderContext(case, dict(spec, ctx=ctx, weight=1))
    case.flow_contexts = list(contexts.values())
    program = case.program
    budget = sum(context.budget() for context in contexts.values()) * 4
    gen_case.prologue(program, case.variant)
    for context in contexts.values():
        context.setup(program)

    program.comment(f"context {STALLED} pyramid at a write quota of 1, responses after "
                    f"{case.params['memory']['fixed_latency']} cycles")
    model.program_doorbell(program, STALLED, len(contexts[STALLED].jobs))
    program.wait(params["waiting_after"])
    program.comment(f"context {WAITING} waits for the pyramid unit")
    program.lines.append("latency_start")
    model.program_doorbell(program, WAITING, len(contexts[WAITING].jobs))
    limit = cases_flow_order.give_up_wait(case, "pyramid", 1) + cases_flow_order.give_up_margin(case)
    first_access(program, f"context{WAITING}_first_pyramid_read", WAITING, 4, limit)

    program.comment("completion")
    for ctx, context in contexts.items():
        model.program_wait_fence(program, ctx, len(context.jobs), budget)
    model.program_wait_idle(program, budget)
    for ctx, context in contexts.items():
        program.read(ctx_reg(ctx, model.CTX_STATUS), 0, model.STATUS_JOBS)
        program.read(ctx_reg(ctx, model.CTX_FAULT_CAUSE), model.FAULT_NONE, 0xF)
        context.add_memory(case.memory)
        context.add_expected(case.expect, len(context.jobs))
        case.config_extra += context.config(False)
    case.max_cycles = 3 * budget


SCENARIOS = {"abort_giveup": scenario_abort_giveup, "pyramid_queued": scenario_pyramid_queued}
