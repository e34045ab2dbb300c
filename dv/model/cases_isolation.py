"""Isolation cases: deadline work against a best-effort context that holds a unit at a low quota."""

from __future__ import annotations

import dataclasses

import numpy as np

import asw_model as model
import cases_stream
import gen_case
from asw_model import ctx_reg

# N and C of the blocking-term table in scheduling.rst, one row each. They are the specification's
# estimates, so they change here whenever a row of that table is restated.
PYRAMID_STRIP_BURSTS = 1120  # row "pyramid strip"
PYRAMID_STRIP_CYCLES = 13_000
FLOW_ROW_BURSTS = 211  # row "flow block row"
FLOW_ROW_CYCLES = 7_000
SCATTER_ROW_BURSTS = 13  # row "scatter block row"
SCATTER_ROW_CYCLES = 600

BLOCKING_ROWS = {
    "warp": (model.WARP_STRIP_BURSTS, model.WARP_STRIP_CYCLES),
    "stream": (cases_stream.STREAM_STRIP_BURSTS, cases_stream.STREAM_STRIP_CYCLES),
    "pyramid": (PYRAMID_STRIP_BURSTS, PYRAMID_STRIP_CYCLES),
    "flow": (FLOW_ROW_BURSTS, FLOW_ROW_CYCLES),
    "scatter": (SCATTER_ROW_BURSTS, SCATTER_ROW_CYCLES),
}

# Read stream of each unit's own data, where the first access of a started segment shows
READ_STREAM = {"warp": 1, "stream": 1, "scatter": 3, "pyramid": 4, "flow": 5}
# Streams of the warp unit: tile cache and vector cache reads, strip writer
WARP_READ_STREAMS = [1, 2]
WARP_WRITE_STREAMS = [1]
JOB_SCATTER = 3
JOB_PYRAMID = 1
JOB_FLOW = 2
START_MARGIN = 200
SAVE_BYTES = 256


@dataclasses.dataclass
class RawJob:
    """Descriptor of a job type that the warp model does not build."""

    descriptor: list[int]
    width: int
    height: int

    def words(self) -> list[int]:
        return self.descriptor

    def set_deadline(self, deadline: int):
        self.descriptor[2] = deadline & 0xFFFF_FFFF
        self.descriptor[3] = (deadline >> 32) & 0xFFFF_FFFF


def descriptor(job_type: int, deadline: int, fields: dict[int, int], pixels: tuple[int, int]) -> RawJob:
    """Descriptor words; pixels is the full-resolution size, for the cycle budget only."""
    words = [0] * model.DESC_WORDS
    words[0] = job_type | (1 << 5)
    words[2] = deadline & 0xFFFF_FFFF
    words[3] = (deadline >> 32) & 0xFFFF_FFFF
    for index, value in fields.items():
        words[index] = value & 0xFFFF_FFFF
    return RawJob(words, *pixels)


def split(address: int) -> tuple[int, int]:
    return address & 0xFFFF_FFFF, address >> 32


def random_area(context: cases_stream.StreamContext, size: int) -> int:
    """A read surface of random bytes, for inputs whose values the case does not check."""
    base = context.reads.take(size)
    words = context.case.rng.integers(0, 1 << 32, size // 4, dtype=np.uint64).astype(np.uint32)
    context.extra_memory.append((base, words))
    return base


def scatter_job(context, blocks_wide: int, blocks_high: int, deadline: int) -> RawJob:
    pitch = model.round_up(blocks_wide * 4, 256)
    rng = context.case.rng
    vectors = model.pack_field(rng.integers(-512, 513, (blocks_high, blocks_wide)),
                               rng.integers(-512, 513, (blocks_high, blocks_wide)))
    source = context.reads.take(blocks_high * pitch)
    context.extra_memory.append((source, model.field_words(vectors, pitch)))
    destination = context.writes.take(blocks_high * pitch)
    fields = {8: blocks_wide | (blocks_high << 16), 9: 128, 12: pitch, 18: pitch}
    fields[10], fields[11] = split(source)
    fields[16], fields[17] = split(destination)
    return descriptor(JOB_SCATTER, deadline, fields, (8 * blocks_wide, 8 * blocks_high))


def pyramid_size(width: int, height: int, last_level: int) -> int:
    size = 0
    level_width, level_height = -(-width // 2), -(-height // 2)
    for _ in range(last_level + 1):
        pitch = model.round_up(-(-level_width // 8) * 64, 256)
        size += pitch * -(-level_height // 8)
        level_width, level_height = -(-level_width // 2), -(-level_height // 2)
    return size


def pyramid_job(context, width: int, height: int, deadline: int) -> RawJob:
    pitch = model.tiled_pitch(width)
    source = random_area(context, -(-height // 8) * pitch)
    pyramid = context.writes.take(pyramid_size(width, height, 0))
    fields = {8: width | (height << 16), 9: 0, 12: pitch}
    fields[10], fields[11] = split(source)
    fields[13], fields[14] = split(pyramid)
    return descriptor(JOB_PYRAMID, deadline, fields, (width, height))


def flow_job(context, width: int, height: int, deadline: int) -> RawJob:
    """A flow job of one level (top level 0) on pyramids of random luma."""
    level_size = pyramid_size(2 * width, 2 * height, 0)
    newest = random_area(context, level_size)
    older = random_area(context, level_size)
    scratch = context.writes.take(4096)
    pitch = model.round_up(-(-width // 4) * 4, 256)
    output = context.writes.take(-(-height // 4) * pitch)
    fields = {8: width | (height << 16), 9: 0, 18: pitch}
    fields[10], fields[11] = split(newest)
    fields[12], fields[13] = split(older)
    fields[14], fields[15] = split(scratch)
    fields[16], fields[17] = split(output)
    return descriptor(JOB_FLOW, deadline, fields, (8 * width, 8 * height))


class UnitContext(cases_stream.StreamContext):
    """A context whose write area is also readable, for the flow unit's scratch and save area."""

    def __init__(self, *args, **kwargs):
        super().__init__(*args, **kwargs)
        self.extra_memory: list[tuple[int, np.ndarray]] = []
        self.save_base = self.writes.take(SAVE_BYTES)

    def windows(self) -> list[model.Window]:
        read, write = super().windows()
        return [read, model.Window(write.base, write.limit, True, True)]

    def add_memory(self, memory, expect, fence):
        super().add_memory(memory, expect, fence)
        for base, words in self.extra_memory:
            memory.add(base, words)


def unit_job(context: UnitContext, unit: str, size: dict, deadline: int):
    if unit == "scatter":
        job = scatter_job(context, size["blocks_wide"], size["blocks_high"], deadline)
    elif unit == "pyramid":
        job = pyramid_job(context, size["width"], size["height"], deadline)
    else:
        job = flow_job(context, size["width"], size["height"], deadline)
    context.jobs.append(job)
    return job


def scenario_blocking(case):
    """Eye frames with paced deadlines while a best-effort holder runs full-width work of one unit
    at a low quota, throttled by a token bucket so that it moves only while an eye boosts it. Each
    frame measures the delay from the eye's doorbell to its first read on the unit and checks it
    against the blocking term of the specification plus the descriptor fetch."""
    params = case.params
    program = case.program
    unit = params["unit"]
    spec = params["holder"]
    quota = spec["quota"]
    holder = UnitContext(case, spec["ctx"], False, quota, spec.get("bucket"))
    frames = params.get("frames", 2)
    latency = case.worst_latency()
    bursts, cycles = BLOCKING_ROWS[unit]
    blocking = cases_stream.blocking_term(case, [holder], bursts, cycles)
    expect = cases_stream.StreamExpect()

    # Holder
    if unit in ("warp", "stream"):
        holder.homography = model.IDENTITY
        surface = holder.surface(spec["width"], spec["height"], "rgba8", spec.get("field"))
        channel = spec.get("channel") if unit == "stream" else None
        holder.job(surface, spec["strip_rows"], channel)
        if channel is not None:
            expect.add(channel, "exact", holder.stream_pixels(surface), spec["strip_rows"])
            holder.outputs.clear()
        elif spec.get("abort", True):
            holder.outputs.clear()
    else:
        unit_job(holder, unit, spec["size"], gen_case.FAR_DEADLINE)
    side = spec.get("side_warp")
    if side:
        # A warp job of the holder beside its held job. Its bytes stay under the bucket while the
        # holder is boosted for the other unit, and it is aborted with the holder, so its output is
        # not compared.
        holder.homography = model.IDENTITY
        surface = holder.surface(side["width"], side["height"], "rgba8", {"kind": "zero"})
        holder.job(surface, side["strip_rows"])
        holder.outputs.clear()
    drain_spec = params.get("drainer")
    drainer = None
    if drain_spec:
        # A context that has run a flow job and then floods the warp unit, so its flow draining
        # share can stay high for as long as it floods. It is aborted at the end.
        drainer = UnitContext(case, drain_spec["ctx"], False, drain_spec.get("quota", [16, 8]), drain_spec["bucket"])
        unit_job(drainer, "flow", drain_spec["flow"], gen_case.FAR_DEADLINE)
        drainer.homography = model.IDENTITY
        warp = drain_spec["warp"]
        surface = drainer.surface(warp["width"], warp["height"], "rgba8", {"kind": "zero"})
        for _ in range(warp["jobs"]):
            drainer.job(surface, warp["strip_rows"], reuse_output=True)
        drainer.outputs.clear()
    others = [holder] + ([drainer] if drainer else [])
    assert not (side and drainer), "the testbench checks one context's bucket"
    checked = holder if side else drainer

    # Eyes: warp frames to memory, or one deadline job of the unit
    eyes = []
    eye_spec = params["eyes"]
    for index, ctx in enumerate(eye_spec.get("contexts", [0, 1])):
        eye = UnitContext(case, ctx, True, eye_spec.get("quota", [32, 16]))
        if unit in ("warp", "stream"):
            eye.surface(eye_spec["width"], eye_spec["height"], "rgba8", {"kind": "smooth", "max_pixels": 32})
            eye.homography = cases_stream.pose({"kind": "rotation", "degrees": 5.0 - 10.0 * index},
                                               eye_spec["width"], eye_spec["height"], case.rng)
            eye.output(eye.surfaces[0])
        else:
            # Every frame's job, so that the windows programmed at set-up cover their surfaces
            for _ in range(frames):
                unit_job(eye, unit, eye_spec["size"], 0)
        eyes.append(eye)
    if unit in ("warp", "stream"):
        strip_rows = eye_spec["strip_rows"]
        allowance = eye_spec["width"] * strip_rows // 2 + 2 * latency + 200
        strips = -(-eye_spec["height"] // strip_rows)
    else:
        allowance = eye_spec["allowance"]
        strips = 1
    interval = len(eyes) * allowance
    lead = latency + 100 + blocking + allowance
    frame_cycles = lead + (len(eyes) - 1) * allowance + (strips - 1) * interval + latency + 600
    limit = latency + 100 + blocking + START_MARGIN
    if expect.channels:
        cases_stream.sink_config(case, expect, 2, 0xF, 0)

    cases_stream.prologue(case, [])
    for context in eyes + others:
        # SAVE_BASE is shadowed, so it is written ahead of the context reset that loads the active copy
        if unit == "flow" or context is drainer:
            program.write(ctx_reg(context.ctx, model.CTX_SAVE_BASE_LO), context.save_base & 0xFFFF_FF00)
            program.write(ctx_reg(context.ctx, model.CTX_SAVE_BASE_HI), context.save_base >> 32)
        model.program_context(program, context.setup())
    if drainer:
        program.comment("a flow job of the draining context, then its warp flood")
        model.program_doorbell(program, drainer.ctx, len(drainer.jobs))
        program.rate_start(drainer.ctx, WARP_READ_STREAMS, WARP_WRITE_STREAMS, *drain_spec["bucket"])
        program.wait(drain_spec["lead"])
    program.comment(f"holder doorbell; blocking term {blocking} cycles, "
                    f"first read due {limit} cycles after each eye doorbell")
    model.program_doorbell(program, holder.ctx, len(holder.jobs))
    if side:
        program.rate_start(holder.ctx, WARP_READ_STREAMS, WARP_WRITE_STREAMS, *spec["bucket"])
    program.wait(params.get("settle", 3000))
    for frame in range(frames):
        begin = program.cycle
        program.comment(f"eye frame {frame}")
        program.lines.append("latency_start")
        for index, eye in enumerate(eyes):
            deadline = program.cycle + lead + index * allowance
            if unit in ("warp", "stream"):
                eye.job(eye.surfaces[0], strip_rows, None, deadline, interval, reuse_output=True)
            else:
                eye.jobs[frame].set_deadline(deadline)
            model.program_doorbell(program, eye.ctx, frame + 1)
        if params.get("check_blocking", True):
            label = f"blocking_{unit}_frame{frame}"
            program.lines.append(f"latency_check {label} {eyes[0].ctx} rd {READ_STREAM[unit]} {limit} {frame_cycles}")
        if frame == 0 and "commit_quota" in params:
            program.comment("the holder is suspended now, so its resume loads the new quota")
            read, write = params["commit_quota"]
            program.write(ctx_reg(holder.ctx, model.CTX_QUOTA), read | (write << 16))
            model.program_commit(program, holder.ctx)
        cases_stream.at(program, begin + frame_cycles)
        for eye in eyes:
            program.read(ctx_reg(eye.ctx, model.CTX_FENCE), frame + 1)
            if unit in ("warp", "stream"):
                program.frame(eye.ctx)

    if checked:
        program.rate_check(f"{case.name}_warp_ctx{checked.ctx}")
    program.comment("completion")
    budget = cases_stream.job_cycles(eyes) + frames * frame_cycles
    if drainer:
        program.write(ctx_reg(drainer.ctx, model.CTX_CONTROL), model.CONTROL_ENABLE | model.CONTROL_ABORT)
        program.poll(ctx_reg(drainer.ctx, model.CTX_STATUS), model.STATE_STOPPED, 3, budget)
        program.read(ctx_reg(drainer.ctx, model.CTX_FAULT_CAUSE), model.FAULT_NONE, 0xF)
    if spec.get("abort", True):
        program.write(ctx_reg(holder.ctx, model.CTX_CONTROL), model.CONTROL_ENABLE | model.CONTROL_ABORT)
        program.poll(ctx_reg(holder.ctx, model.CTX_STATUS), model.STATE_STOPPED, 3, budget)
        program.read(ctx_reg(holder.ctx, model.CTX_FAULT_CAUSE), model.FAULT_NONE, 0xF)
        fences = {eye.ctx: frames for eye in eyes}
    else:
        fences = {eye.ctx: frames for eye in eyes}
        fences[holder.ctx] = len(holder.jobs)
        model.program_wait_fence(program, holder.ctx, len(holder.jobs), budget)
    model.program_wait_idle(program, budget)
    for eye in eyes:
        program.read(ctx_reg(eye.ctx, model.CTX_MISS_COUNT), 0)
        program.read(ctx_reg(eye.ctx, model.CTX_EVENT), 0, model.EVENT_MISS | model.EVENT_FAULT)
        program.read(ctx_reg(eye.ctx, model.CTX_FAULT_CAUSE), model.FAULT_NONE, 0xF)
    if unit not in ("warp", "stream"):
        # The outputs of these units are left to their own cases, so only the fence is expected
        for eye in eyes:
            eye.outputs.clear()
    cases_stream.add_memory(case, eyes + others, fences)
    if unit in ("warp", "stream"):
        for eye in eyes:
            base, pitch, _ = eye.outputs[0]
            case.config_extra.append(f"strip_check {eye.ctx} {base:x} {pitch:x} {eye_spec['width']:x} "
                                     f"{eye_spec['height']:x} {strip_rows:x}")
    case.max_cycles = 2 * budget + 100_000


def commit_bucket(case, context, enable: int, rate: int, depth: int):
    """Commits a bucket that no segment start takes, and waits for the register block to load it."""
    program = case.program
    program.comment(f"context {context.ctx} commits a bucket of rate {rate} and depth {depth}, enable {enable}")
    program.write(ctx_reg(context.ctx, model.CTX_CLASS), int(context.deadline_class) | (enable << 1))
    program.write(ctx_reg(context.ctx, model.CTX_BUCKET_RATE), rate)
    program.write(ctx_reg(context.ctx, model.CTX_BUCKET_DEPTH), depth)
    model.program_commit(program, context.ctx)
    limit = model.COMMIT_WAIT_CYCLES + 4 * model.APB_CYCLES
    program.poll(ctx_reg(context.ctx, model.CTX_STATUS), 0, model.STATUS_COMMIT_PENDING, limit)


def scenario_stream_stuck(case):
    """A best-effort stream job whose bucket is committed to rate 0 in mid-strip, and a second
    best-effort warp job rung once the stream strip has stalled past the give-up count. The stream
    strip is never given up, so the second job's first texel read is due within the holder's turn,
    the give-up count, the rest of the stream strip at the global limits (the blocking term's
    stream-strip row) and the descriptor fetch. The holder is unblocked only after that bound."""
    params = case.params
    program = case.program
    spec = params["holder"]
    waiter_spec = params["waiter"]
    latency = case.worst_latency()
    expect = cases_stream.StreamExpect()

    holder = UnitContext(case, spec["ctx"], False, spec.get("quota", [16, 8]))
    holder.homography = model.IDENTITY
    surface = holder.surface(spec["width"], spec["height"], "rgba8", {"kind": "zero"})
    holder.job(surface, spec["strip_rows"], spec["channel"])
    expect.add(spec["channel"], "exact", holder.stream_pixels(surface), spec["strip_rows"])
    holder.outputs.clear()

    waiter = UnitContext(case, waiter_spec["ctx"], False, waiter_spec.get("quota", [16, 8]))
    waiter.homography = model.IDENTITY
    surface = waiter.surface(waiter_spec["width"], waiter_spec["height"], "rgba8", {"kind": "zero"})
    waiter.job(surface, waiter_spec["strip_rows"])

    bursts, cycles = BLOCKING_ROWS["stream"]
    rest = cases_stream.blocking_term(case, [holder], bursts, cycles)
    limit = latency + 100 + model.TURN_CYCLES + model.GIVE_UP_CYCLES + rest + START_MARGIN
    contexts = [holder, waiter]
    cases_stream.sink_config(case, expect, 2, 0xF, 0)
    cases_stream.prologue(case, contexts)

    # Holder stalled in mid-strip
    program.comment("holder doorbell, and its bucket at rate 0 once its first strip reads")
    program.lines.append("latency_start")
    model.program_doorbell(program, holder.ctx, len(holder.jobs))
    program.lines.append(f"latency_check holder_first_texel_read {holder.ctx} rd {READ_STREAM['stream']} "
                         f"3000 6000")
    program.wait(params.get("stall_after", 300))
    commit_bucket(case, holder, 1, 0, 0)
    program.wait(model.GIVE_UP_CYCLES + 100)

    # Second best-effort job behind the stalled stream strip
    program.comment(f"waiter doorbell; first texel read due within {limit} cycles")
    program.lines.append("latency_start")
    model.program_doorbell(program, waiter.ctx, len(waiter.jobs))
    program.lines.append(f"latency_check waiter_first_texel_read {waiter.ctx} rd {READ_STREAM['warp']} "
                         f"{limit} {2 * limit}")
    model.program_wait_fence(program, waiter.ctx, len(waiter.jobs), 4 * limit)

    # Holder unblocked
    commit_bucket(case, holder, 0, 0, 0)
    budget = cases_stream.job_cycles(contexts) + 4 * limit
    fences = {context.ctx: len(context.jobs) for context in contexts}
    cases_stream.finish(case, contexts, fences, budget)
    cases_stream.add_memory(case, contexts, fences)
    case.max_cycles = 2 * budget + 8 * limit + 100_000


SCENARIOS = {"blocking": scenario_blocking, "stream_stuck": scenario_stream_stuck}
