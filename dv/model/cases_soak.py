"""Random soak of commits, give-ups, aborts and resets beside the eyes' deadline chains."""

from __future__ import annotations

import dataclasses
import random

import asw_model as model
import cases_flow_order
import cases_isolation_chain as chains
from asw_model import ctx_reg

EYES = (0, 1)
OTHERS = (2, 3, 4, 5, 6, 7)
FRAMES = [(64, 64), (128, 64), (64, 128)]
WARP_FRAMES = [(128, 64), (256, 64), (128, 128), (256, 128)]
STRIP_ROWS = [8, 16, 32, 64]
READ_QUOTAS = [4, 8, 16, 32]
WRITE_QUOTAS = [2, 4, 8, 16]
WEIGHTS = [0, 1, 1, 2, 3, 4, 8]
DRR_QUANTA = [0, 1, 256, 1024, 4096, 16384, 0xFF_FFFF]
FLOW_QUANTA = [0, 256, 8192, 0xFF_FFFF]
THROTTLES = ["bucket0", "bucket_drain", "read_quota0", "write_quota0", "quota0"]
FLOOD_BUCKET = (4096, 65536)

# Cycles between two events of the program
EVENT_GAP = (1_200, 5_000)
# Commits of one context lie this far apart, so that each is loaded whole before the next and
# the commit flag must read clear before the next one is written
COMMIT_SPACING = model.COMMIT_WAIT_CYCLES + 76
# An aborted context is reset this long after its ABORT, and must be STOPPED within the stop bound
# of its units, as far as the reset's slot reaches
STOP_LEAD = (8_000, 16_000)
STOP_POLL = 4_000
# Least poll, one status read and the read period
STOP_POLL_LEAST = 4 + 4 * model.APB_CYCLES
CHAIN_UNITS = ("pyramid", "flow", "scatter", "warp")
RESET_SLOT = STOP_POLL + 60
# No event lands this close before an eye doorbell or check, so that neither is delayed
EYE_GUARD = 100
# Limit of each completion poll after the last event, the case's own
COMPLETION_CYCLES = 600_000


@dataclasses.dataclass(frozen=True)
class Registers:
    """Shadow values of the bandwidth registers that the soak commits."""

    klass: int
    quota: int
    rate: int
    depth: int


@dataclasses.dataclass
class SoakState:
    normal: Registers
    shadow: Registers
    mode: str = "normal"
    last_commit: int | None = None
    after_reset: str = "normal"


def throttled(normal: Registers, kind: str, rng: random.Random) -> Registers:
    """A best-effort register set under which the context cannot move data, or stops once its
    bucket has drained."""
    bucket_class = 2
    if kind == "bucket0":
        return Registers(bucket_class, normal.quota, 0, 0)
    if kind == "bucket_drain":
        return Registers(bucket_class, normal.quota, 0, 512 * rng.randint(1, 16))
    reads, writes = normal.quota & 0x3F, normal.quota >> 16
    if kind == "read_quota0":
        return dataclasses.replace(normal, quota=writes << 16)
    if kind == "write_quota0":
        return dataclasses.replace(normal, quota=reads)
    return dataclasses.replace(normal, quota=0)


class WarpContext(cases_flow_order.OrderContext):
    """A best-effort context whose ring repeats one plain warp job, so that the warp unit has
    best-effort candidates while the chains wait on their fences."""

    role = "warp"
    bucket = None

    def place_inputs(self, spec: dict) -> dict:
        return self.inputs[0] if self.inputs else super().place_inputs(spec)

    def place_job(self, spec: dict, inputs: dict):
        return dataclasses.replace(self.jobs[0]) if self.jobs else super().place_job(spec, inputs)


def random_params(rng: random.Random) -> list[dict]:
    """Eyes as in iso_chain, and six best-effort contexts of random quotas and weights: four
    chains of random size and strips, one of them flooding the warp unit under a fast bucket,
    and two rings of plain warp jobs."""
    specs = []
    for index, ctx in enumerate(EYES):
        sign = 1 if index == 0 else -1
        specs.append({"ctx": ctx, "class": "deadline", "role": "eye", "quota": [32, 16], "ring_log2": 5,
                      "chain": {"frame": [64, 64], "levels": 2, "strip_rows": 16,
                                "shift": [round(rng.uniform(-4, 4), 1), round(rng.uniform(-4, 4), 1)],
                                "pose": {"kind": "rotation", "degrees": sign * 5.0}}})
    flood, *warps = rng.sample(OTHERS, 3)
    for ctx in OTHERS:
        if ctx in warps:
            job = {"kind": "warp", "frame": list(rng.choice(WARP_FRAMES)), "strip_rows": rng.choice([8, 16, 32])}
            specs.append({"ctx": ctx, "role": "warp", "ring_log2": 5, "weight": rng.choice([1, 1, 2, 3]),
                          "quota": [rng.choice(READ_QUOTAS), rng.choice(WRITE_QUOTAS)], "strip_check": False,
                          "jobs": [job] * rng.randint(8, 16)})
            continue
        shift = [round(rng.uniform(-4, 4), 1), round(rng.uniform(-4, 4), 1)]
        spec = {"ctx": ctx, "role": "mix", "repeats": rng.randint(2, 4), "ring_log2": 5,
                "weight": rng.choice([1, 1, 2, 3]),
                "quota": [rng.choice(READ_QUOTAS), rng.choice(WRITE_QUOTAS)],
                "chain": {"frame": list(rng.choice(FRAMES)), "levels": 2, "shift": shift,
                          "strip_rows": rng.choice(STRIP_ROWS)}}
        if ctx == flood:
            spec.update(role="flood", repeats=rng.randint(1, 2), warps=2,
                        bucket={"rate": FLOOD_BUCKET[0], "depth": FLOOD_BUCKET[1]})
            spec["chain"].update(frame=[128, 64], strip_rows=64)
        specs.append(spec)
    return specs


def random_memory(rng: random.Random) -> dict:
    return {"latency": [rng.choice([10, 20, 50]), rng.choice([80, 150, 250])],
            "backpressure": rng.choice([0, 10, 20]), "reorder": rng.randint(0, 1),
            "interleave": rng.randint(0, 1), "raw_hazard": rng.randint(0, 1)}


def at(program: model.Program, cycle: int):
    program.lines.append(f"at {cycle}")
    program.cycle = cycle


class Planner:
    """Draws the soak events in time order. Each event is (time, kind, ctx, argument)."""

    def __init__(self, rng: random.Random, states: dict[int, SoakState], has_bucket: set[int],
                 eye_times: list[int]):
        self.rng = rng
        self.states = states
        self.has_bucket = has_bucket
        self.eye_times = eye_times
        self.events: list[tuple] = []
        self.busy: list[tuple[int, int]] = []
        self.resets: dict[int, int] = {}

    def free(self, start: int, end: int) -> bool:
        if any(start - 40 <= time <= end + EYE_GUARD for time in self.eye_times):
            return False
        return all(end < low or start > high for low, high in self.busy)

    def next_free(self, time: int, length: int) -> int:
        while not self.free(time, time + length):
            time += 50
        return time

    def apply_resets(self, time: int):
        for ctx, reset in list(self.resets.items()):
            if reset <= time:
                state = self.states[ctx]
                state.mode = state.after_reset
                state.last_commit = None
                del self.resets[ctx]

    def commit(self, time: int, ctx: int, registers: Registers, mode: str, label: str):
        state = self.states[ctx]
        self.events.append((time, "commit", ctx, (registers, state.last_commit is not None, label)))
        state.shadow = registers
        state.mode = mode
        state.last_commit = time

    def draw(self, time: int):
        rng = self.rng
        self.apply_resets(time)
        if rng.random() < 0.12:
            if rng.random() < 0.75:
                self.events.append((time, "drr_quantum", None, rng.choice(DRR_QUANTA)))
            else:
                self.events.append((time, "flow_quantum", None, rng.choice(FLOW_QUANTA)))
            return
        ctx = rng.choice([ctx for ctx, state in self.states.items() if state.mode != "stopped"])
        state = self.states[ctx]
        commit_ok = state.last_commit is None or time - state.last_commit >= COMMIT_SPACING
        choices = [("abort", 1)]
        if commit_ok:
            choices.append(("weight", 1))
            if state.mode == "normal":
                choices.append(("throttle", 4))
                if ctx not in self.has_bucket:
                    choices.append(("deadline", 1))
            elif state.mode == "throttled":
                choices.append(("release", 5))
            else:
                choices.append(("best_effort", 3))
        action = rng.choices([name for name, _ in choices], [weight for _, weight in choices])[0]
        if action == "abort":
            reset = self.next_free(time + rng.randint(*STOP_LEAD), RESET_SLOT)
            self.busy.append((reset, reset + RESET_SLOT))
            self.resets[ctx] = reset
            restore = rng.random() < 0.5
            if restore:
                state.after_reset = "normal"
            else:
                state.after_reset = state.mode
            self.events.append((time, "abort", ctx, None))
            self.events.append((reset, "reset", ctx, state.normal if restore else None))
            if restore:
                state.shadow = state.normal
            state.mode = "stopped"
        elif action == "weight":
            self.events.append((time, "weight", ctx, (rng.choice(WEIGHTS), state.last_commit is not None)))
            state.last_commit = time
        elif action == "throttle":
            kind = rng.choice(THROTTLES)
            self.commit(time, ctx, throttled(state.normal, kind, rng), "throttled", kind)
        elif action == "deadline":
            self.commit(time, ctx, dataclasses.replace(state.normal, klass=1), "deadline", "deadline class")
        else:
            self.commit(time, ctx, state.normal, "normal", "released" if action == "release" else "best-effort class")

    def plan(self, first: int, end: int):
        time = first
        while True:
            time += self.rng.randint(*EVENT_GAP)
            time = self.next_free(time, 20)
            if time >= end:
                break
            self.draw(time)

    def finish(self, time: int) -> int:
        """Releases every throttle once the eyes are done, after the last reset, and returns the
        time after the last event."""
        last = max([time] + [reset + RESET_SLOT for reset in self.resets.values()])
        self.apply_resets(last)
        time = last + 200
        for ctx, state in sorted(self.states.items()):
            if state.mode == "throttled":
                if state.last_commit is not None:
                    time = max(time, state.last_commit + COMMIT_SPACING)
                self.commit(time, ctx, state.normal, "normal", "released at the end")
                time += 20
        return time


def scenario_soak(case):
    """Eyes run the chain every frame with deadlines on every segment while six best-effort
    contexts run chains under random commits of buckets, quotas, weights and classes, random
    aborts and context resets, and random DRR_QUANTUM and FLOW_QUANTUM values. Every surface
    must equal the model and every eye frame must be on time."""
    import gen_case

    seed = case.params["seed"]
    rng = random.Random(seed)
    case.params.setdefault("memory", random_memory(rng))
    specs = random_params(rng)
    program = case.program
    contexts = [WarpContext(case, spec) if spec["role"] == "warp" else chains.ChainContext(case, spec)
                for spec in specs]
    case.flow_contexts = contexts
    eyes = [c for c in contexts if c.role == "eye"]
    others = [c for c in contexts if c.role != "eye"]
    latency = case.worst_latency()

    # A best-effort context made deadline class runs whole segments, so the eyes also wait for
    # one warp strip of it at half rate
    warps = [job for c in others if c.bucket is None for job in c.jobs if isinstance(job, model.WarpJob)]
    extra = max(job.width * job.strip_rows // 2 for job in warps) + 4 * latency
    plan = chains.eye_schedule(case, eyes, [c for c in others if c.role != "warp"], extra)
    for context in others:
        if context.role != "warp":
            context.first_warps()
            context.pipeline(context.params["repeats"])
        assert len(context.jobs) < 1 << context.ring_log2

    begin = case.params.get("settle", 2000) + 40 * len(contexts) + 600
    starts = [begin + frame * plan["period"] for frame in range(case.params.get("frames", 4))]
    for eye_index, eye in enumerate(eyes):
        for frame, start in enumerate(starts):
            if frame:
                eye.repeat()
            first = 0 if frame == 0 else len(eye.jobs) - 4
            offsets = ([plan["pyramid"]] * (2 if frame == 0 else 1)
                       + [plan["flow"], plan["scatter"], plan["warp"] + eye_index * plan["strip"]])
            eye.set_deadlines(first, [start + offset for offset in offsets], plan["interval"])
        assert len(eye.jobs) < 1 << eye.ring_log2

    # Set-up and best-effort doorbells
    gen_case.prologue(program, case.variant)
    for context in contexts:
        context.setup(program)
    program.comment("best-effort doorbells")
    for context in others:
        model.program_doorbell(program, context.ctx, len(context.jobs))
    program.perf_start()
    program.comment("eye frames every {period} cycles; pyramid, flow and scatter due {pyramid}, {flow} and "
                    "{scatter} cycles after the doorbell, first strip {warp}, strips every {interval}".format(**plan))
    assert program.cycle < begin

    # Soak events between the eye frames
    states = {}
    for context in others:
        bucket = context.bucket or {}
        normal = Registers(2 if context.bucket else 0, context.quota[0] | (context.quota[1] << 16),
                           bucket.get("rate", 0), bucket.get("depth", 0))
        states[context.ctx] = SoakState(normal=normal, shadow=normal)
    eye_events = [(start, "frame", None, frame) for frame, start in enumerate(starts)]
    eye_events += [(start + plan["check"], "check", None, frame) for frame, start in enumerate(starts)]
    planner = Planner(rng, states, {c.ctx for c in others if c.bucket}, [time for time, *_ in eye_events])
    last_check = max(time for time, *_ in eye_events)
    planner.plan(program.cycle + 200, last_check)
    end = planner.finish(last_check + 300)
    case.soak_planner = planner

    tails = {eye.ctx: 0 for eye in eyes}
    stop_limits = stop_bounds(case, contexts)
    aborted = {}
    order = {"frame": 0, "check": 1}
    for time, kind, ctx, argument in sorted(eye_events + planner.events, key=lambda e: (e[0], order.get(e[1], 2))):
        program.wait_until(time)
        if kind == "frame":
            program.comment(f"eye frame {argument}")
            for eye in eyes:
                tails[eye.ctx] = 5 if argument == 0 else tails[eye.ctx] + 4
                model.program_doorbell(program, eye.ctx, tails[eye.ctx])
        elif kind == "check":
            program.comment(f"eye frame {argument} complete")
            for eye in eyes:
                program.read(ctx_reg(eye.ctx, model.CTX_FENCE), 5 + 4 * argument)
                program.read(ctx_reg(eye.ctx, model.CTX_MISS_COUNT), 0)
                program.frame(eye.ctx)
            if argument == len(starts) - 1:
                for context in others:
                    program.report(f"{case.name}_ctx{context.ctx}_fence", ctx_reg(context.ctx, model.CTX_FENCE))
        elif kind == "commit":
            registers, loaded_before, label = argument
            program.comment(f"context {ctx} commits {label}")
            if loaded_before:
                program.read(ctx_reg(ctx, model.CTX_STATUS), 0, model.STATUS_COMMIT_PENDING)
            write_registers(program, ctx, registers)
            model.program_commit(program, ctx)
        elif kind == "weight":
            weight, loaded_before = argument
            program.comment(f"context {ctx} commits weight {weight}")
            if loaded_before:
                program.read(ctx_reg(ctx, model.CTX_STATUS), 0, model.STATUS_COMMIT_PENDING)
            program.write(ctx_reg(ctx, model.CTX_WEIGHT), weight)
            model.program_commit(program, ctx)
        elif kind == "drr_quantum":
            program.comment(f"DRR_QUANTUM {argument:#x}")
            program.write(model.REG_DRR_QUANTUM, argument)
        elif kind == "flow_quantum":
            program.comment(f"FLOW_QUANTUM {argument:#x}")
            program.write(model.REG_FLOW_QUANTUM, argument)
        elif kind == "abort":
            program.comment(f"context {ctx} aborted")
            aborted[ctx] = program.cycle
            program.write(ctx_reg(ctx, model.CTX_CONTROL), model.CONTROL_ENABLE | model.CONTROL_ABORT)
        elif kind == "reset":
            context = next(c for c in others if c.ctx == ctx)
            limit = stop_poll(aborted.pop(ctx), time, stop_limits[ctx])
            program.comment(f"context {ctx} must be STOPPED {stop_limits[ctx]} cycles after its ABORT, "
                            f"then it is reset and rung again")
            program.poll(ctx_reg(ctx, model.CTX_STATUS), model.STATE_STOPPED, 3, limit)
            at(program, time + STOP_POLL + 20)
            program.read(ctx_reg(ctx, model.CTX_FAULT_CAUSE), model.FAULT_NONE, 0xF)
            program.read(ctx_reg(ctx, model.CTX_EVENT), model.EVENT_STOPPED, model.EVENT_FAULT | model.EVENT_STOPPED)
            if argument is not None:
                program.comment("bandwidth registers back to the context's own in the shadow copy")
                write_registers(program, ctx, argument)
            program.write(ctx_reg(ctx, model.CTX_CONTROL), model.CONTROL_RESET)
            program.read(ctx_reg(ctx, model.CTX_STATUS), model.STATE_IDLE, 0x13)
            program.read(ctx_reg(ctx, model.CTX_FENCE), 0)
            program.write(ctx_reg(ctx, model.CTX_EVENT), 0xF)
            program.write(ctx_reg(ctx, model.CTX_CONTROL), model.CONTROL_ENABLE)
            model.program_doorbell(program, ctx, len(context.jobs))
    # Every commit must have been loaded before the last reads
    program.wait_until(end + COMMIT_SPACING)

    # Completion
    budget = COMPLETION_CYCLES
    program.comment("completion")
    for context in others:
        model.program_wait_fence(program, context.ctx, len(context.jobs), budget)
    model.program_wait_idle(program, budget)
    program.perf_stop(case.name, 0)
    check_contexts_done(case, contexts)
    case.max_cycles = end + 2 * budget + 20 * latency


def stop_bounds(case, contexts) -> dict[int, int]:
    """Stop bound of each best-effort context over the units it runs on. The work ahead of its
    last beats is served at the least quota of a context that can be deadline class, because a
    best-effort context without a bucket can be committed deadline class."""
    from cases_abort_giveup import stop_bound

    quota = model.MAX_WRITES
    for context in contexts:
        if context.role == "eye" or context.bucket is None:
            quota = min(quota, *context.quota)
    bounds = {}
    for context in contexts:
        if context.role == "eye":
            continue
        units = ("warp",) if context.role == "warp" else CHAIN_UNITS
        bounds[context.ctx] = max(stop_bound(unit, case.worst_latency(), quota=quota) for unit in units)
    return bounds


def stop_poll(abort: int, reset: int, bound: int) -> int:
    """Poll limit at the reset: what is left of the bound after the ABORT write, held to the
    reset's slot. A bound that reaches past the slot is held to the slot, as before."""
    return min(STOP_POLL, max(STOP_POLL_LEAST, abort + bound + STOP_POLL_LEAST - reset))


def check_contexts_done(case, contexts):
    """Every context ends with no job, commit, fault, miss or event left, and its surfaces are
    checked against the model."""
    program = case.program
    for context in contexts:
        ctx = context.ctx
        program.read(ctx_reg(ctx, model.CTX_STATUS), 0, model.STATUS_JOBS | model.STATUS_COMMIT_PENDING)
        program.read(ctx_reg(ctx, model.CTX_FAULT_CAUSE), model.FAULT_NONE, 0xF)
        program.read(ctx_reg(ctx, model.CTX_MISS_COUNT), 0)
        program.read(ctx_reg(ctx, model.CTX_EVENT), 0, model.EVENT_MISS | model.EVENT_FAULT)
        context.add_memory(case.memory)
        context.add_expected(case.expect, len(context.jobs))
        case.config_extra += context.config(True)


def write_registers(program: model.Program, ctx: int, registers: Registers):
    program.write(ctx_reg(ctx, model.CTX_CLASS), registers.klass)
    program.write(ctx_reg(ctx, model.CTX_QUOTA), registers.quota)
    program.write(ctx_reg(ctx, model.CTX_BUCKET_RATE), registers.rate)
    program.write(ctx_reg(ctx, model.CTX_BUCKET_DEPTH), registers.depth)


SCENARIOS = {"soak": scenario_soak}
