"""Flow context switches under a full best-effort write cap: read-back order and leaving contexts."""

from __future__ import annotations

import numpy as np

import asw_flow_model as flow
import asw_model as model
import cases_flow
from asw_model import ctx_reg

# Descriptor fetch and choice, the last write responses and the fence write-back at the case's
# worst latency
BOUND_MARGIN_LATENCIES = 6
BOUND_MARGIN_FIXED = 500
# A one-strip job's descriptor fetch and start, which loads a commit
COMMIT_LOAD_CYCLES = 5_000
GIVE_UP_MARGIN_FIXED = 300
# Cycles from a flow start to its restore read, which opens a measured turn
TURN_START_SLACK = 100


class OrderContext(cases_flow.FlowContext):
    """A flow context that can also run plain warp jobs: identity pose, zero field, a random
    source of its own and a linear output, so that the output equals the source."""

    def place_inputs(self, spec: dict) -> dict:
        if spec["kind"] != "warp" or "frame" not in spec:
            return super().place_inputs(spec)
        width, height = spec["frame"]
        texels = self.rng.integers(0, 1 << 32, (height, width), dtype=np.uint64).astype(np.uint32)
        pitch = model.tiled_pitch(width)
        words = model.tiled_words(texels, pitch, self.rng)
        base = self.layout.take(len(words) * 4)
        self.initial.append((base, words))
        return {"fmt": model.FMT_RGBA8, "frame": texels, "src_base": base, "src_pitch": pitch}

    def place_job(self, spec: dict, inputs: dict):
        if spec["kind"] != "warp" or "frame" not in spec:
            return super().place_job(spec, inputs)
        common = {key: spec[key] for key in ("wait", "wait_value", "signal", "irq") if key in spec}
        height, width = inputs["frame"].shape
        strip_rows = spec.get("strip_rows", 16)
        pitch = model.linear_pitch(width)
        span = model.linear_span(width, height, pitch)
        base = self.layout.take(span)
        self.initial.append((base, cases_flow.OUTPUT_CANARY | (self.ctx << 20)
                             | np.arange(span // 4, dtype=np.uint32)))
        field = np.zeros((-(-height // 8), -(-width // 8)), dtype=np.uint32)
        pixels = model.warp_frame(inputs["frame"], inputs["fmt"], field, model.IDENTITY, strip_rows)
        self.expect_rows(base, pitch, pixels)
        if self.params.get("strip_check", True):
            self.strip_check = f"strip_check {self.ctx} {base:x} {pitch:x} {width:x} {height:x} {strip_rows:x}"
        return model.WarpJob(width=width, height=height, fmt=inputs["fmt"], strip_rows=strip_rows,
                             src_base=inputs["src_base"], src_pitch=inputs["src_pitch"], field_base=0,
                             field_pitch=0, out_base=base, out_pitch=pitch, zero_field=True,
                             deadline=cases_flow.FAR_DEADLINE, strip_interval=cases_flow.FAR_INTERVAL, **common)

    def config(self, boostable: bool) -> list[str]:
        lines = super().config(boostable)
        if self.params.get("order_check"):
            # Reads of the save area and of the coarser fields must wait for the writes before them
            lines.append(f"order_region {self.save_base:x} {self.save_base + flow.SAVE_BYTES - 1:x}")
            for job in self.jobs:
                if isinstance(job, cases_flow.FlowJob):
                    span = flow.scratch_span(job.width, job.height)
                    lines.append(f"order_region {job.scratch_base:x} {job.scratch_base + span - 1:x}")
        return lines

    def flow_rows(self) -> int:
        return sum(flow.flow_segments(job.height, job.top_level) for job in self.jobs
                   if isinstance(job, cases_flow.FlowJob))


def worst_latency(case) -> int:
    memory = case.params.get("memory", {})
    return max(memory.get("fixed_latency", 0), memory.get("latency", [1, 1])[1])


def flow_row_cycles() -> int:
    """C of the flow block row in the blocking table."""
    import cases_isolation

    return cases_isolation.BLOCKING_ROWS["flow"][1]


def completion_bound(case, context: OrderContext) -> int:
    """The context's flow rows at the blocking table's C each, and the margin."""
    margin = BOUND_MARGIN_LATENCIES * worst_latency(case) + BOUND_MARGIN_FIXED
    return context.flow_rows() * flow_row_cycles() + margin


def give_up_wait(case, unit: str, weight: int) -> int:
    """Longest wait of a best-effort candidate behind a stalled segment: the holder's turn (none on
    the scatter unit, where another context's job ends it), GIVE_UP_CYCLES, the drain of 32 reads
    of 8 beats at the worst latency, the flow unit's sweep in progress and the choice."""
    turn = 0 if unit == "scatter" else weight * model.TURN_CYCLES
    drain = worst_latency(case) + model.MAX_READS * 8
    sweep = model.FLOW_SWEEP_CYCLES if unit == "flow" else 0
    return turn + model.GIVE_UP_CYCLES + drain + sweep + model.CHOICE_CYCLES


def give_up_margin(case) -> int:
    """Descriptor fetch and decode at the worst latency before the candidate waits, and the
    unit's first request after its start."""
    return 2 * worst_latency(case) + GIVE_UP_MARGIN_FIXED


# Steps that the flow scenario hands on, each called with the case, the contexts by number,
# the fence values signalled so far and the step's arguments


def step_be_cap(case, contexts, signalled, reads: int, writes: int):
    case.program.comment(f"best-effort caps of {reads} reads and {writes} writes")
    case.program.write(model.REG_BE_CAP, reads | (writes << 16))


def step_drr_quantum(case, contexts, signalled, quantum: int):
    case.program.write(model.REG_DRR_QUANTUM, quantum)


def step_flow_quantum(case, contexts, signalled, quantum: int):
    case.program.comment(f"flow unit quantum of {quantum} bytes")
    case.program.write(model.REG_FLOW_QUANTUM, quantum)


def step_quota(case, contexts, signalled, ctx: int, reads: int, writes: int):
    program = case.program
    program.comment(f"context {ctx} commits quotas of {reads} reads and {writes} writes")
    program.write(ctx_reg(ctx, model.CTX_QUOTA), reads | (writes << 16))
    model.program_commit(program, ctx)


def step_bucket(case, contexts, signalled, ctx: int, enable: int, rate: int, depth: int):
    program = case.program
    program.comment(f"context {ctx} commits a bucket of rate {rate} and depth {depth}, enable {enable}")
    program.write(ctx_reg(ctx, model.CTX_CLASS), int(contexts[ctx].deadline_class) | (enable << 1))
    program.write(ctx_reg(ctx, model.CTX_BUCKET_RATE), rate)
    program.write(ctx_reg(ctx, model.CTX_BUCKET_DEPTH), depth)
    model.program_commit(program, ctx)


def step_commit_loaded(case, contexts, signalled, ctx: int):
    """Waits until a segment start has loaded the context's commit."""
    case.program.poll(ctx_reg(ctx, model.CTX_STATUS), 0, model.STATUS_COMMIT_PENDING, COMMIT_LOAD_CYCLES)


def step_commit_wait(case, contexts, signalled, ctx: int):
    """Waits for a commit that no segment start will take, which the register block must load
    within its wait. Four APB reads cover the poll's own round trip."""
    limit = model.COMMIT_WAIT_CYCLES + 4 * model.APB_CYCLES
    case.program.comment(f"context {ctx} must load its commit within {limit} cycles")
    case.program.poll(ctx_reg(ctx, model.CTX_STATUS), 0, model.STATUS_COMMIT_PENDING, limit)


def step_first_access(case, contexts, signalled, label: str, ctx: int, direction: str, stream: int,
                      limit: int):
    """Waits from the last latency_start for the context's first address handshake on a stream."""
    case.program.lines.append(f"latency_check {label} {ctx} {direction} {stream} {limit} {2 * limit}")


def step_latency_start(case, contexts, signalled):
    case.program.lines.append("latency_start")


def step_fence_bound(case, contexts, signalled, ctx: int):
    bound = completion_bound(case, contexts[ctx])
    case.program.comment(f"context {ctx} must signal within {contexts[ctx].flow_rows()} flow rows "
                         f"of {flow_row_cycles()} cycles and the margin, {bound} cycles")
    model.program_wait_fence(case.program, ctx, signalled[ctx], bound)


def step_flow_row_bound(case, contexts, signalled, label: str, ctx: int, direction: str, stream: int):
    """First access of the context on a stream within one flow row and the margin."""
    limit = flow_row_cycles() + BOUND_MARGIN_LATENCIES * worst_latency(case) + BOUND_MARGIN_FIXED
    step_first_access(case, contexts, signalled, label, ctx, direction, stream, limit)


def step_give_up_bound(case, contexts, signalled, label: str, ctx: int, direction: str, stream: int,
                       unit: str, weight: int, holders: int = 1):
    """First access of a waiting context on a stream within the give-up wait behind each of
    holders stalled contexts that come before it in the round, and the margin."""
    limit = holders * give_up_wait(case, unit, weight) + give_up_margin(case)
    case.program.comment(f"context {ctx} waits behind {holders} stalled {unit} segment(s) of weight {weight}")
    step_first_access(case, contexts, signalled, label, ctx, direction, stream, limit)


def step_fence_give_up_bound(case, contexts, signalled, ctx: int, unit: str, weight: int):
    """The context's flow rows, one give-up wait and the margins."""
    bound = completion_bound(case, contexts[ctx]) + give_up_wait(case, unit, weight) + give_up_margin(case)
    case.program.comment(f"context {ctx} must signal within its flow rows and one give-up wait, {bound} cycles")
    model.program_wait_fence(case.program, ctx, signalled[ctx], bound)


def step_blocking_bound(case, contexts, signalled, label: str, ctx: int, direction: str, stream: int):
    """First access of a deadline context within the warp strip's blocking term and the margin."""
    latency = worst_latency(case)
    limit = model.blocking_term(16, 16, latency) + give_up_margin(case)
    step_first_access(case, contexts, signalled, label, ctx, direction, stream, limit)


def step_bucket_shadow(case, contexts, signalled, ctx: int, enable: int, rate: int, depth: int):
    """Bucket registers written without COMMIT, for a context reset to load."""
    program = case.program
    program.comment(f"context {ctx} bucket of rate {rate} and depth {depth}, enable {enable}, in the shadow copy")
    program.write(ctx_reg(ctx, model.CTX_CLASS), int(contexts[ctx].deadline_class) | (enable << 1))
    program.write(ctx_reg(ctx, model.CTX_BUCKET_RATE), rate)
    program.write(ctx_reg(ctx, model.CTX_BUCKET_DEPTH), depth)


def step_turn_start(case, contexts, signalled, ctx: int, quantum: int):
    """Times the context's flow turns between writes to its save area. A turn must reach the
    quantum in flow bytes or last a turn of time, less the restore read's place after the start."""
    context = contexts[ctx]
    least = model.TURN_CYCLES * max(context.params.get("weight", 1), 1) - TURN_START_SLACK
    case.program.lines.append(f"turn_start {ctx} {context.save_base:x} {context.save_base + flow.SAVE_BYTES - 1:x} "
                              f"{quantum * max(context.params.get('weight', 1), 1)} {least}")


def step_turn_check(case, contexts, signalled, label: str):
    case.program.lines.append(f"turn_check {label}")


def step_abort_sweep(case, contexts, signalled, ctx: int, first: int, step: int, count: int):
    """Rings the context's doorbell and aborts it after a delay, count times with growing delays,
    so that some aborts land while its flow start is held or just after it was taken."""
    program = case.program
    for index in range(count):
        delay = first + index * step
        program.comment(f"context {ctx} offered again, aborted {delay} cycles after its doorbell")
        model.program_doorbell(program, ctx, 1)
        program.wait(delay)
        program.write(ctx_reg(ctx, model.CTX_CONTROL), model.CONTROL_ENABLE | model.CONTROL_ABORT)
        program.poll(ctx_reg(ctx, model.CTX_STATUS), model.STATE_STOPPED, 3, 50_000)
        program.read(ctx_reg(ctx, model.CTX_FAULT_CAUSE), model.FAULT_NONE, 0xF)
        program.write(ctx_reg(ctx, model.CTX_CONTROL), model.CONTROL_RESET)
        program.read(ctx_reg(ctx, model.CTX_STATUS), model.STATE_IDLE, 0x13)
        program.write(ctx_reg(ctx, model.CTX_EVENT), 0xF)
        program.write(ctx_reg(ctx, model.CTX_CONTROL), model.CONTROL_ENABLE)
    signalled[ctx] = 0


cases_flow.STEPS.update({
    "be_cap": step_be_cap,
    "drr_quantum": step_drr_quantum,
    "flow_quantum": step_flow_quantum,
    "quota": step_quota,
    "bucket": step_bucket,
    "latency_start": step_latency_start,
    "first_access": step_first_access,
    "commit_loaded": step_commit_loaded,
    "commit_wait": step_commit_wait,
    "flow_row_bound": step_flow_row_bound,
    "fence_bound": step_fence_bound,
    "abort_sweep": step_abort_sweep,
    "give_up_bound": step_give_up_bound,
    "fence_give_up_bound": step_fence_give_up_bound,
    "blocking_bound": step_blocking_bound,
    "bucket_shadow": step_bucket_shadow,
    "turn_start": step_turn_start,
    "turn_check": step_turn_check,
})


def scenario_flow_order(case):
    """The flow steps with contexts that can also run plain warp jobs."""
    case.flow_contexts = [OrderContext(case, spec) for spec in case.params["flow_contexts"]]
    cases_flow.scenario_flow_steps(case)


SCENARIOS = {"flow_order": scenario_flow_order}
