"""Stream cases of ASW_MV: stream jobs, the sink's expected strips and the stream scenarios."""

from __future__ import annotations

import dataclasses

import numpy as np

import asw_model as model
import gen_case
from asw_model import ctx_reg

IRQ_STREAM_WATCHDOG = 1 << 8
# A run of 64 cycles without TREADY never comes from random backpressure of 50% or less
# (0.5^64), so every stream case arms the watchdog and expects it quiet.
QUIET_WATCHDOG = 64
STREAM_STRIP_BURSTS = 780
STREAM_STRIP_CYCLES = 8640
OUTPUT_OFFSET = 0x0200_0000
# Stream strips that can be started and not yet complete in the buffer, all of which a stop closes
STARTED_STRIPS = 3
SEGMENT = 64
CANARY = 0xC300_0000


@dataclasses.dataclass
class Surface:
    width: int
    height: int
    fmt: int
    texels: np.ndarray
    field: np.ndarray
    zero_field: bool
    src_base: int
    src_pitch: int
    src_words: np.ndarray
    field_base: int
    field_pitch: int


@dataclasses.dataclass
class StreamStrip:
    index: int
    pixels: np.ndarray
    skips: list = dataclasses.field(default_factory=list)


class StreamExpect:
    """Strips each channel must carry, in order, grouped by job."""

    def __init__(self):
        self.channels: dict[int, list[tuple[str, list[StreamStrip]]]] = {}

    def add(self, channel: int, mode: str, pixels: np.ndarray, strip_rows: int, skips=None):
        assert mode in ("exact", "cut", "reset")
        strips = []
        for index, first in enumerate(range(0, pixels.shape[0], strip_rows)):
            lines = pixels[first:first + strip_rows]
            assert strip_rows in (8, 16), "stream strips have 8 or 16 rows"
            strips.append(StreamStrip(index, lines, (skips or {}).get(index, [])))
        self.channels.setdefault(channel, []).append((mode, strips))

    def text(self, channel: int) -> str:
        out = []
        for mode, strips in self.channels[channel]:
            out.append(f"job {mode} {len(strips)}")
            for strip in strips:
                lines, width = strip.pixels.shape
                skips = "".join(f" {line} {segment}" for line, segment in strip.skips)
                out.append(f"strip {strip.index} {lines} {width} {len(strip.skips)}{skips}")
                out.extend(" ".join(f"{p:08x}" for p in row) for row in strip.pixels.tolist())
        return "\n".join(out) + "\n"

    def files(self) -> dict[str, str]:
        return {f"stream_{channel}.txt": self.text(channel) for channel in sorted(self.channels)}

    def config(self) -> list[str]:
        return [f"stream_expect {channel}" for channel in sorted(self.channels)]


class StreamContext:
    """A context with any number of source surfaces, in a read area, and linear outputs, in a
    write area, each covered by one window."""

    def __init__(self, case, ctx: int, deadline_class: bool = False, quota=(16, 8), bucket=None,
                 weight: int = 1, pose=None, ring_log2: int = 3):
        self.case = case
        self.ctx = ctx
        self.deadline_class = deadline_class
        self.quota = tuple(quota)
        self.bucket = bucket
        self.weight = weight
        self.ring_log2 = ring_log2
        self.region = gen_case.REGION * (ctx + 1)
        self.reads = gen_case.Allocator(self.region)
        self.writes = gen_case.Allocator(self.region + OUTPUT_OFFSET)
        self.ring_base = self.reads.take((1 << ring_log2) * model.DESC_BYTES)
        self.fence_addr = self.writes.take(256)
        self.homography = model.IDENTITY if pose is None else pose
        self.jobs: list[model.WarpJob] = []
        self.outputs: list[tuple[int, int, np.ndarray]] = []
        self.surfaces: list[Surface] = []
        self.channel: int | None = None

    def surface(self, width: int, height: int, fmt: str = "rgba8", field: dict | None = None) -> Surface:
        rng = self.case.rng
        fmt_code = model.FORMAT_NAMES[fmt]
        texels = rng.integers(0, 1 << 32, (height, width), dtype=np.uint64).astype(np.uint32)
        src_pitch = model.tiled_pitch(width)
        src_words = model.tiled_words(texels, src_pitch, rng)
        src_base = self.reads.take(len(src_words) * 4)
        words, zero = gen_case.make_field(field or {}, rng, width, height)
        field_pitch = model.field_pitch(width)
        field_span = (words.shape[0] - 1) * field_pitch + model.round_up(words.shape[1] * 4, 256)
        field_base = self.reads.take(field_span)
        surface = Surface(width, height, fmt_code, texels, words, zero, src_base, src_pitch, src_words,
                          field_base, field_pitch)
        self.surfaces.append(surface)
        return surface

    def copy(self, surface: Surface) -> Surface:
        """The same texels and field at new addresses."""
        src_base = self.reads.take(len(surface.src_words) * 4)
        field_span = len(model.field_words(surface.field, surface.field_pitch)) * 4
        field_base = self.reads.take(field_span)
        copy = dataclasses.replace(surface, src_base=src_base, field_base=field_base)
        self.surfaces.append(copy)
        return copy

    def pixels(self, surface: Surface) -> np.ndarray:
        """The warped frame in the source format."""
        return model.warp_frame(surface.texels, surface.fmt, None if surface.zero_field else surface.field,
                                self.homography)

    def job(self, surface: Surface, strip_rows: int, channel: int | None = None,
            deadline: int = gen_case.FAR_DEADLINE, interval: int = gen_case.FAR_INTERVAL,
            reuse_output: bool = False, **fields) -> model.WarpJob:
        """A warp job to the stream when channel is given, otherwise to a linear output, a new one
        unless reuse_output asks for the last one again."""
        job = model.WarpJob(
            width=surface.width, height=surface.height, fmt=surface.fmt, strip_rows=strip_rows,
            src_base=surface.src_base, src_pitch=surface.src_pitch,
            field_base=surface.field_base, field_pitch=surface.field_pitch,
            out_base=0, out_pitch=0, zero_field=surface.zero_field,
            to_stream=channel is not None, channel=channel or 0,
            deadline=deadline & model.TIME_MASK, strip_interval=interval)
        if channel is None:
            if not (reuse_output and self.outputs):
                self.output(surface)
            job.out_base, job.out_pitch, _ = self.outputs[-1]
        for key, value in fields.items():
            assert hasattr(job, key), key
            setattr(job, key, value)
        self.jobs.append(job)
        return job

    def output(self, surface: Surface):
        """A linear output for the surface's frame. The windows are programmed once, so a context
        must take its outputs before its set-up."""
        pitch = model.linear_pitch(surface.width)
        base = self.writes.take(model.linear_span(surface.width, surface.height, pitch))
        self.outputs.append((base, pitch, self.pixels(surface)))

    def stream_pixels(self, surface: Surface) -> np.ndarray:
        return model.to_stream(self.pixels(surface), surface.fmt)

    def windows(self) -> list[model.Window]:
        return [
            model.Window(self.ring_base, self.reads.next - 1, True, False),
            model.Window(self.fence_addr, max(self.writes.next - 1, self.fence_addr + 255), False, True),
        ]

    def setup(self) -> model.ContextSetup:
        return model.ContextSetup(
            ctx=self.ctx, ring_base=self.ring_base, ring_log2=self.ring_log2, fence_addr=self.fence_addr,
            windows=self.windows(), homography=self.homography, deadline_class=self.deadline_class,
            weight=self.weight, read_quota=self.quota[0], write_quota=self.quota[1],
            bucket_enable=self.bucket is not None, bucket_rate=self.bucket[0] if self.bucket else 0,
            bucket_depth=self.bucket[1] if self.bucket else 0)

    def add_memory(self, memory: model.MemoryImage, expect: model.MemoryImage, fence: int | None):
        memory.add(self.ring_base, model.ring_words([job.words() for job in self.jobs], self.ring_log2))
        for surface in self.surfaces:
            memory.add(surface.src_base, surface.src_words)
            memory.add(surface.field_base, model.field_words(surface.field, surface.field_pitch))
        for base, pitch, pixels in self.outputs:
            height, width = pixels.shape
            canary = canary_words(self.ctx, height, pitch // 4)
            memory.add(base, model.linear_words(canary[:, :width], pitch, canary))
            expect.add(base, model.linear_words(pixels, pitch, canary))
        if fence is not None:
            expect.add(self.fence_addr, [fence])


def canary_words(ctx: int, rows: int, columns: int) -> np.ndarray:
    index = np.arange(rows * columns, dtype=np.uint32).reshape(rows, columns)
    return np.uint32(CANARY) | (np.uint32(ctx) << 20) | (index & 0xFFFFF)


def at(program: model.Program, cycle: int):
    """Waits for an absolute cycle, which makes the program time known again after a wait on the
    sink or a poll; the testbench fails the case if that cycle has passed."""
    program.lines.append(f"at {cycle}")
    program.cycle = cycle


def stream_wait(program: model.Program, channel: int, strips: int, max_cycles: int):
    program.lines.append(f"stream_wait {channel} {strips} {max_cycles}")
    program.cycle = None


def pose(spec: dict | None, width: int, height: int, rng) -> tuple:
    return gen_case.make_pose(spec or {}, rng, width, height)


# Timing allowances


def latency(case) -> int:
    return case.worst_latency()


def stream_allowance(case, pixels: int, tready_backpressure: int) -> int:
    """Cycles for one stream strip from its start to its last beat: the warp at 2 pixels a clock,
    then the stream at 4 pixels a beat under the sink's TREADY drops, and two read latencies."""
    streaming = pixels * 100 // (4 * (100 - tready_backpressure))
    return pixels // 2 + streaming + 2 * latency(case) + 200


def blocking_term(case, holders: list[StreamContext], bursts: int = model.WARP_STRIP_BURSTS,
                  cycles: int = model.WARP_STRIP_CYCLES) -> int:
    """The specification's blocking term for the best-effort holders. A boosted holder is served
    at the global limits, so its own quotas do not change the result."""
    read_quota = min(holder.quota[0] for holder in holders)
    write_quota = min(holder.quota[1] for holder in holders)
    return model.blocking_term(read_quota, write_quota, latency(case), bursts, cycles)


# Program pieces


def prologue(case, contexts: list[StreamContext], irq_mask: int = 0, watchdog: int = QUIET_WATCHDOG):
    program = case.program
    gen_case.prologue(program, case.variant, irq_mask)
    program.write(model.REG_STREAM_WATCHDOG, watchdog)
    for context in contexts:
        model.program_context(program, context.setup())


def early_check(case, contexts: list[StreamContext], delay: int = 3000):
    """No fault once the first descriptors are decoded, so that a refused job fails the case at
    once instead of at the end of a long poll."""
    case.program.wait(delay)
    for context in contexts:
        case.program.read(ctx_reg(context.ctx, model.CTX_FAULT_CAUSE), model.FAULT_NONE, 0xF)


def finish(case, contexts: list[StreamContext], fences: dict[int, int], budget: int):
    program = case.program
    program.comment("completion")
    for context in contexts:
        if context.ctx in fences:
            model.program_wait_fence(program, context.ctx, fences[context.ctx], budget)
    model.program_wait_idle(program, budget)
    for context in contexts:
        program.read(ctx_reg(context.ctx, model.CTX_FAULT_CAUSE), model.FAULT_NONE, 0xF)
        if context.deadline_class:
            program.read(ctx_reg(context.ctx, model.CTX_MISS_COUNT), 0)
    program.read(model.REG_IRQ_STATUS, 0, IRQ_STREAM_WATCHDOG)


def sink_config(case, expect: StreamExpect, grants: int = 2, mask: int = 0xF, backpressure: int = 0,
                scanout: dict | None = None):
    case.config_extra.append(f"stream_grants {mask} {grants}")
    case.config_extra.append(f"stream_backpressure {backpressure}")
    for channel, (capacity, rate, strip_pixels) in (scanout or {}).items():
        case.config_extra.append(f"stream_scanout {channel} {capacity} {rate} {strip_pixels}")
    case.config_extra += expect.config()
    case.extra_files = expect.files()


def add_memory(case, contexts: list[StreamContext], fences: dict[int, int | None]):
    """Memory images, and the memory model's windows and quotas, of the case's own contexts."""
    for context in contexts:
        context.add_memory(case.memory, case.expect, fences.get(context.ctx))
        for index, window in enumerate(context.windows()):
            case.config_extra.append(f"window {context.ctx} {index} {window.base:x} {window.limit:x} "
                                     f"{window.perm()}")
        boostable = model.boostable([other.deadline_class for other in contexts])
        quota = model.memory_quota(context.quota, context.deadline_class, boostable)
        case.config_extra.append(f"quota {context.ctx} {quota[0]} {quota[1]}")


def job_cycles(contexts: list[StreamContext]) -> int:
    pixels = sum(job.width * job.height for context in contexts for job in context.jobs)
    return 12 * pixels // 4 + 40_000


def make_context(case, spec: dict) -> StreamContext:
    context = StreamContext(case, spec["ctx"], spec.get("class") == "deadline", spec.get("quota", [16, 8]),
                            spec.get("bucket"), spec.get("weight", 1), ring_log2=spec.get("ring_log2", 3))
    size = spec.get("pose_size", [spec.get("width", 256), spec.get("height", 64)])
    context.homography = pose(spec.get("pose"), size[0], size[1], case.rng)
    return context


# Scenarios


def scenario_stream_jobs(case):
    """Every context runs its list of jobs in ring order, each to its stream channel or to memory,
    with the sink's grants, TREADY backpressure or scanout from the parameter file."""
    params = case.params
    expect = StreamExpect()
    contexts = []
    for spec in params["stream_contexts"]:
        context = make_context(case, spec)
        for job_spec in spec["jobs"]:
            surface = context.surface(job_spec["width"], job_spec["height"], job_spec.get("format", "rgba8"),
                                      job_spec.get("field"))
            channel = job_spec.get("channel")
            context.job(surface, job_spec["strip_rows"], channel)
            if channel is not None:
                expect.add(channel, "exact", context.stream_pixels(surface), job_spec["strip_rows"])
        contexts.append(context)
    sink = params.get("sink", {})
    sink_config(case, expect, sink.get("grants", 2), sink.get("mask", 0xF), sink.get("backpressure", 0),
                {int(k): v for k, v in sink.get("scanout", {}).items()})

    prologue(case, contexts)
    for channel, held in params.get("grants_held", {}).items():
        case.program.comment(f"channel {channel} takes {held} grants before any strip starts")
        case.program.wait(params.get("grant_wait", 500))
        case.program.lines.append(f"stream_granted {channel} {held}")
    case.program.comment("doorbells")
    for context in contexts:
        model.program_doorbell(case.program, context.ctx, len(context.jobs))
    early_check(case, contexts)
    budget = job_cycles(contexts)
    fences = {context.ctx: len(context.jobs) for context in contexts}
    finish(case, contexts, fences, budget)
    for channel, jobs in sorted(expect.channels.items()):
        case.program.lines.append(f"stream_count {channel} {sum(len(strips) for _, strips in jobs)}")
    add_memory(case, contexts, fences)
    case.max_cycles = 3 * budget


def scenario_stream_throughput(case):
    """One full eye streamed with random TREADY drops; the PERF line runs from the doorbell to the
    last beat."""
    params = case.params
    spec = params["stream_contexts"][0]
    context = make_context(case, spec)
    surface = context.surface(spec["width"], spec["height"], spec.get("format", "rgba8"), spec.get("field"))
    channel = spec.get("channel", 0)
    context.job(surface, spec["strip_rows"], channel)
    expect = StreamExpect()
    expect.add(channel, "exact", context.stream_pixels(surface), spec["strip_rows"])
    sink = params.get("sink", {})
    sink_config(case, expect, sink.get("grants", 4), 1 << channel, sink.get("backpressure", 0))

    program = case.program
    prologue(case, [context])
    budget = job_cycles([context])
    program.perf_start()
    model.program_doorbell(program, context.ctx, 1)
    stream_wait(program, channel, -(-spec["height"] // spec["strip_rows"]), budget)
    program.perf_stop(params.get("label", case.name), spec["width"] * spec["height"], gen_case.perf_target(params))
    finish(case, [context], {context.ctx: 1}, budget)
    add_memory(case, [context], {context.ctx: 1})
    case.max_cycles = 2 * budget


def ring_eye_frame(case, eyes, surfaces, strip_rows, plan, frame: int):
    program = case.program
    program.comment(f"eye frame {frame}: strips due from {plan['lead']} cycles after the doorbell, "
                    f"every {plan['interval']}")
    for index, (eye, surface) in enumerate(zip(eyes, surfaces)):
        eye.job(surface, strip_rows, eye.channel,
                deadline=program.cycle + plan["lead"] + index * plan["allowance"], interval=plan["interval"])
        model.program_doorbell(program, eye.ctx, frame + 1)


def make_eyes(case, spec: dict) -> tuple[list[StreamContext], list[Surface]]:
    eyes, surfaces = [], []
    for index, ctx in enumerate(spec.get("contexts", [0, 1])):
        eye = StreamContext(case, ctx, True, spec.get("quota", [32, 16]))
        surface = eye.surface(spec["width"], spec["height"], "rgba8", spec.get("field", {"kind": "smooth"}))
        degrees = 5.0 if index % 2 == 0 else -5.0
        eye.homography = pose({"kind": "rotation", "degrees": degrees}, spec["width"], spec["height"], case.rng)
        eye.channel = spec.get("channels", [0, 1])[index]
        eyes.append(eye)
        surfaces.append(surface)
    return eyes, surfaces


def scenario_stream_scanout(case):
    """Both eyes stream into FIFOs that grant whole strips by room and drain at scanout rate, while
    best-effort warp jobs to memory share the unit. The eyes' strips are due at the scanout pace,
    and the best-effort contexts must move bytes while the eyes run."""
    params = case.params
    eye_spec = params["eyes"]
    eyes, surfaces = make_eyes(case, eye_spec)
    others = []
    for spec in params["best_effort"]:
        context = make_context(case, spec)
        for _ in range(spec.get("jobs", 1)):
            surface = context.surface(spec["width"], spec["height"], "rgba8", spec.get("field"))
            context.job(surface, spec["strip_rows"])
        others.append(context)
    strip_rows = eye_spec["strip_rows"]
    strip_pixels = eye_spec["width"] * strip_rows
    scanout = params["scanout"]
    rate = scanout["pixels_per_kilocycle"]

    blocking = blocking_term(case, others)
    program = case.program
    expect = StreamExpect()
    frames = eye_spec.get("frames", 1)
    strips = -(-eye_spec["height"] // strip_rows)
    for eye, surface in zip(eyes, surfaces):
        for _ in range(frames):
            expect.add(eye.channel, "exact", eye.stream_pixels(surface), strip_rows)
    sink_config(case, expect, 2, 0xF, 0,
                {eye.channel: (scanout["strips"] * strip_pixels, rate, strip_pixels) for eye in eyes})

    prologue(case, eyes + others)
    program.comment("best-effort doorbells")
    for context in others:
        model.program_doorbell(program, context.ctx, len(context.jobs))
    program.wait(params.get("settle", 2000))
    drain = strip_pixels * 1000 // rate
    allowance = stream_allowance(case, strip_pixels, 0)
    lead = latency(case) + 100 + blocking + allowance

    # A strip can start only once its FIFO has room, so the strips fall due at the drain's pace
    interval = max(drain, 2 * allowance)
    program.comment(f"eye frames: strip s due {lead} + s * {interval} cycles after the doorbell "
                    f"(scanout of a strip takes {drain})")
    program.bytes_start()
    for frame in range(frames):
        begin = program.cycle
        for index, (eye, surface) in enumerate(zip(eyes, surfaces)):
            eye.job(surface, strip_rows, eye.channel, deadline=begin + lead + index * allowance + 4,
                    interval=interval)
            model.program_doorbell(program, eye.ctx, frame + 1)
        program.wait_until(begin + lead + strips * interval + 400)
        for eye in eyes:
            program.read(ctx_reg(eye.ctx, model.CTX_FENCE), frame + 1)
    program.comment("best-effort progress during the eye frames")
    for context in others:
        program.bytes_within(100, [context.ctx])
    budget = job_cycles(eyes + others)
    case.max_cycles = program.cycle + 3 * budget
    fences = {context.ctx: len(context.jobs) for context in eyes + others}
    finish(case, eyes + others, fences, budget)
    add_memory(case, eyes + others, fences)


def scenario_stream_preempt(case):
    """Eye stream strips arrive while a best-effort stream strip holds the warp unit (SR-3) or while
    an overlay channel has run out of grants (SR-2). The eyes' strips are due within the stream
    row of the blocking term, and the overlay completes once it has grants again."""
    params = case.params
    eye_spec = params["eyes"]
    eyes, surfaces = make_eyes(case, eye_spec)
    spec = params["overlay"]
    overlay = make_context(case, spec)
    overlay_surface = overlay.surface(spec["width"], spec["height"], "rgba8", spec.get("field"))
    channel = spec["channel"]
    overlay.job(overlay_surface, spec["strip_rows"], channel)
    strip_rows = eye_spec["strip_rows"]
    sink = params.get("sink", {})
    backpressure = sink.get("backpressure", 0)

    expect = StreamExpect()
    for eye, surface in zip(eyes, surfaces):
        expect.add(eye.channel, "exact", eye.stream_pixels(surface), strip_rows)
    expect.add(channel, "exact", overlay.stream_pixels(overlay_surface), spec["strip_rows"])
    sink_config(case, expect, sink.get("grants", 2), 0xF, backpressure)

    program = case.program
    blocking = blocking_term(case, [overlay], STREAM_STRIP_BURSTS, STREAM_STRIP_CYCLES)
    strip_pixels = eye_spec["width"] * strip_rows
    allowance = stream_allowance(case, strip_pixels, backpressure)
    plan = {"allowance": allowance, "interval": len(eyes) * allowance,
            "lead": latency(case) + 100 + blocking + allowance}
    prologue(case, eyes + [overlay])
    program.comment("overlay doorbell")
    model.program_doorbell(program, overlay.ctx, 1)
    early_check(case, [overlay], 1000)
    stop_after = params.get("grants_stop_after")
    if stop_after is not None:
        program.comment(f"the overlay channel gets no grant after {stop_after} strips")
        ready = program.cycle + params["grants_stop_by"]
        stream_wait(program, channel, stop_after, params["grants_stop_by"])
        program.lines.append(f"stream_grants {0xF & ~(1 << channel)} {sink.get('grants', 2)}")
        at(program, ready)
    program.wait(params.get("settle", 3000))
    ring_eye_frame(case, eyes, surfaces, strip_rows, plan, 0)
    strips = -(-eye_spec["height"] // strip_rows)
    deadline_end = plan["lead"] + (len(eyes) - 1) * allowance + (strips - 1) * plan["interval"]
    early_check(case, eyes, 1000)
    for eye in eyes:
        model.program_wait_fence(program, eye.ctx, 1, deadline_end + 20_000)
        program.read(ctx_reg(eye.ctx, model.CTX_MISS_COUNT), 0)
    if stop_after is not None:
        program.comment("the overlay has not finished without grants, and finishes once granted")
        program.read(ctx_reg(overlay.ctx, model.CTX_FENCE), 0)
        program.lines.append(f"stream_grants 15 {sink.get('grants', 2)}")
    budget = job_cycles(eyes + [overlay])
    fences = {context.ctx: len(context.jobs) for context in eyes + [overlay]}
    finish(case, eyes + [overlay], fences, budget)
    add_memory(case, eyes + [overlay], fences)
    case.max_cycles = 4 * budget + blocking


def scenario_stream_stop(case):
    """A best-effort stream context is stopped in mid-strip by ABORT or by an error response while
    an eye streams. Its open strip is closed with the error flag, every row segment of it either
    the model's or zero, and after a context reset its re-run and the eye's next frame are exact."""
    params = case.params
    eye_spec = params["eyes"]
    eyes, surfaces = make_eyes(case, eye_spec)
    spec = params["victim"]
    victim = make_context(case, spec)
    surface = victim.surface(spec["width"], spec["height"], "rgba8", spec.get("field"))
    channel = spec["channel"]
    strip_rows = spec["strip_rows"]
    victim.job(surface, strip_rows, channel)
    eye_rows = eye_spec["strip_rows"]
    how = params["stop"]
    error_strip = params["error_strip"]
    program = case.program

    skips = {}
    rerun = surface
    if how == "fault":
        tile_x, tile_y = params["tile"]
        assert (tile_y * 8) // strip_rows == error_strip
        tile = surface.src_base + tile_y * surface.src_pitch + tile_x * 256
        case.config_extra.append(f"error_region {tile:x} {tile + 255:x} rd")
        skips = error_skips(surface.width, strip_rows, tile_x, tile_y)
        rerun = victim.copy(surface)
    pixels = victim.stream_pixels(surface)
    expect = StreamExpect()
    expect.add(channel, "cut", pixels, strip_rows, skips)
    expect.add(channel, "exact", pixels, strip_rows)
    for eye, eye_surface in zip(eyes, surfaces):
        for _ in range(2):
            expect.add(eye.channel, "exact", eye.stream_pixels(eye_surface), eye_rows)
            eye.job(eye_surface, eye_rows, eye.channel)
    sink_config(case, expect, 2, 0xF, params.get("sink", {}).get("backpressure", 0))

    budget = job_cycles(eyes + [victim])
    prologue(case, eyes + [victim], 1 << victim.ctx)
    program.write(ctx_reg(victim.ctx, model.CTX_EVENT_ENABLE), model.EVENT_STOPPED)
    model.program_doorbell(program, victim.ctx, 1)
    program.comment("first eye frame")
    for eye in eyes:
        model.program_doorbell(program, eye.ctx, 1)
    early_check(case, eyes, 1000)
    for eye in eyes:
        model.program_wait_fence(program, eye.ctx, 1, budget)
    cause = model.FAULT_RESP_RD
    if how == "abort":
        program.comment("the victim crawls on its token bucket, so it is in mid-strip when it is aborted")
        program.wait(params.get("abort_after", 2000))
        program.write(ctx_reg(victim.ctx, model.CTX_CONTROL), model.CONTROL_ENABLE | model.CONTROL_ABORT)
        cause = model.FAULT_NONE
    program.wait_irq(budget)
    program.poll(ctx_reg(victim.ctx, model.CTX_STATUS), model.STATE_STOPPED, 3, 20_000)
    program.read(ctx_reg(victim.ctx, model.CTX_FAULT_CAUSE), cause, 0xF)
    program.read(ctx_reg(victim.ctx, model.CTX_FENCE), 0)
    program.comment("second eye frame behind the closed strip")
    for eye in eyes:
        model.program_doorbell(program, eye.ctx, 2)
    stream_wait(program, channel, error_strip + 1, budget)
    program.lines.append(f"stream_errors {channel} 1 {STARTED_STRIPS}")

    program.comment("context reset with the bucket off, and a re-run")
    program.write(ctx_reg(victim.ctx, model.CTX_EVENT), 0xF)
    program.write(ctx_reg(victim.ctx, model.CTX_CLASS), 0)
    program.write(ctx_reg(victim.ctx, model.CTX_CONTROL), model.CONTROL_RESET)
    program.read(ctx_reg(victim.ctx, model.CTX_STATUS), model.STATE_IDLE, 0x13)
    if rerun is not surface:
        # The error region stays, so the re-run's descriptor is pointed at a copy of the surface
        descriptor = victim.ring_base
        program.mem_write(descriptor + 40, rerun.src_base & 0xFFFF_FFFF)
        program.mem_write(descriptor + 52, rerun.field_base & 0xFFFF_FFFF)
    program.write(ctx_reg(victim.ctx, model.CTX_CONTROL), model.CONTROL_ENABLE)
    model.program_doorbell(program, victim.ctx, 1)
    fences = {eye.ctx: 2 for eye in eyes}
    fences[victim.ctx] = 1
    finish(case, eyes + [victim], fences, budget)
    program.lines.append(f"stream_errors {channel} 1 {STARTED_STRIPS}")
    add_memory(case, eyes + [victim], fences)
    case.max_cycles = 4 * budget


def error_skips(width: int, strip_rows: int, tile_x: int, tile_y: int) -> dict:
    """Row segments of the strip that reads an erroring tile whose pixels may use its texels, with
    one pixel of margin for the bilinear neighbours."""
    skips = {}
    for y in range(tile_y * 8 - 1, tile_y * 8 + 8):
        if y < 0:
            continue
        strip, line = divmod(y, strip_rows)
        for segment in range(-(-width // SEGMENT)):
            first, last = segment * SEGMENT, min(width, segment * SEGMENT + SEGMENT) - 1
            if first <= tile_x * 8 + 7 and last >= tile_x * 8 - 1:
                skips.setdefault(strip, []).append((line, segment))
    return skips


def scenario_stream_watchdog(case):
    """TREADY held low inside an accepted strip raises IRQ_STATUS.STREAM_WATCHDOG after the
    programmed count while the strip waits, and the strip then completes exactly."""
    params = case.params
    spec = params["stream_contexts"][0]
    context = make_context(case, spec)
    surface = context.surface(spec["width"], spec["height"], "rgba8", spec.get("field"))
    channel = spec["channel"]
    context.job(surface, spec["strip_rows"], channel)
    expect = StreamExpect()
    expect.add(channel, "exact", context.stream_pixels(surface), spec["strip_rows"])
    sink_config(case, expect, 2, 0xF, 0)
    watchdog = params["watchdog"]
    program = case.program
    budget = job_cycles([context])
    gen_case.prologue(program, case.variant, IRQ_STREAM_WATCHDOG)
    program.write(model.REG_STREAM_WATCHDOG, watchdog)
    model.program_context(program, context.setup())
    model.program_doorbell(program, context.ctx, 1)
    early_check(case, [context], 1000)
    stream_wait(program, channel, 1, budget)

    program.comment("a stall shorter than the count raises nothing")
    program.lines.append(f"stream_stall {watchdog // 2}")
    program.wait(watchdog)
    program.read(model.REG_IRQ_STATUS, 0, IRQ_STREAM_WATCHDOG)

    program.comment("a long stall inside the next strip raises the interrupt, and the strip waits")
    program.lines.append(f"stream_stall {params['stall']}")
    program.wait_irq(params["stall"])
    program.read(model.REG_IRQ_STATUS, IRQ_STREAM_WATCHDOG, IRQ_STREAM_WATCHDOG)
    program.lines.append(f"stream_count {channel} 1")
    program.lines.append("stream_stall 0")
    program.wait(20)
    program.write(model.REG_IRQ_STATUS, IRQ_STREAM_WATCHDOG)
    program.read(model.REG_IRQ_STATUS, 0, IRQ_STREAM_WATCHDOG)
    model.program_wait_fence(program, context.ctx, 1, budget)
    model.program_wait_idle(program, budget)
    program.read(ctx_reg(context.ctx, model.CTX_FAULT_CAUSE), model.FAULT_NONE, 0xF)
    add_memory(case, [context], {context.ctx: 1})
    case.max_cycles = 3 * budget + params["stall"]


def scenario_stream_reset(case):
    """A block reset while strips stream on two channels, an APB access and a grant in the first
    cycle after it, then a clean re-run whose strips are exact."""
    params = case.params
    contexts = []
    expect = StreamExpect()
    for spec in params["stream_contexts"]:
        context = make_context(case, spec)
        surface = context.surface(spec["width"], spec["height"], "rgba8", spec.get("field"))
        context.job(surface, spec["strip_rows"], spec["channel"])
        pixels = context.stream_pixels(surface)
        expect.add(spec["channel"], "reset", pixels, spec["strip_rows"])
        expect.add(spec["channel"], "exact", pixels, spec["strip_rows"])
        contexts.append(context)
    sink_config(case, expect, 2, 0xF, params.get("sink", {}).get("backpressure", 0))
    program = case.program
    budget = job_cycles(contexts)
    prologue(case, contexts)
    for context in contexts:
        model.program_doorbell(program, context.ctx, 1)
    early_check(case, contexts, 1000)
    first = params["stream_contexts"][0]
    program.lines.append(f"stream_wait {first['channel']} {params['reset_after_strips']} {budget}")
    program.wait(params.get("reset_delay", 300))
    program.comment("block reset in mid-strip, then an access in the first cycle after it")
    program.block_reset(params.get("reset_cycles", 8))
    program.read(model.REG_ID, model.ID_VALUE)
    program.read(model.REG_STATUS, 1, 1)
    program.read(model.REG_IRQ_STATUS, 0)
    program.read(model.REG_STREAM_WATCHDOG, 0)
    for context in contexts:
        program.read(ctx_reg(context.ctx, model.CTX_STATUS), 0)
        program.read(ctx_reg(context.ctx, model.CTX_RING_HEAD), 0)
    program.comment("clean re-run")
    prologue(case, contexts)
    for context in contexts:
        model.program_doorbell(program, context.ctx, 1)
    fences = {context.ctx: 1 for context in contexts}
    finish(case, contexts, fences, budget)
    add_memory(case, contexts, fences)
    case.max_cycles = 3 * budget


SCENARIOS = {
    "stream_jobs": scenario_stream_jobs,
    "stream_throughput": scenario_stream_throughput,
    "stream_scanout": scenario_stream_scanout,
    "stream_preempt": scenario_stream_preempt,
    "stream_stop": scenario_stream_stop,
    "stream_watchdog": scenario_stream_watchdog,
    "stream_reset": scenario_stream_reset,
}
