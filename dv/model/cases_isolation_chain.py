"""Isolation cases with every unit: eye chains on deadlines beside best-effort chains that flood or fault."""

from __future__ import annotations

import dataclasses

import numpy as np

import asw_depth_model as depth
import asw_flow_model as flow
import asw_model as model
import asw_scatter_model as scatter
import cases_depth
import cases_flow
import cases_scatter
from asw_model import ctx_reg

SPILL_ALIGN = 1 << 20


def chain_specs(chain: dict) -> list[dict]:
    """Both pyramids, the flow between them, the scatter and the warp, each waiting for the one before."""
    width, height = chain["frame"]
    levels = chain.get("levels", 3)
    scene = {"kind": "texture", "shift": chain.get("shift", [3.0, -2.0])}
    specs = [
        {"kind": "pyramid", "frame": [width, height], "take": "older", "last_level": levels, "scene": scene},
        {"kind": "pyramid", "frame": [width, height], "pair_of": 0, "last_level": levels},
        {"kind": "flow", "from_pyramids": [1, 0], "top_level": levels, "wait": True, "wait_value": 2},
        {"kind": "scatter", "source": 2, "phase": chain.get("phase", 128), "wait": True, "wait_value": 3},
        {"kind": "warp", "colour_of": 1, "field": 3, "strip_rows": chain.get("strip_rows", 16),
         "wait": True, "wait_value": 4},
    ]
    # A flow context keeps the pyramids and the flow only
    return specs[:3] if chain.get("flow_only") else specs


class ChainContext(cases_flow.FlowContext):
    """One context running the chain over its own surfaces. Repeats rewrite the same surfaces
    with the same data, so a repeat that is cut short by an abort leaves them unchanged."""

    # Jobs of each eye frame after the first, which also holds the older pyramid
    frame_jobs = 4

    def __init__(self, case, params: dict):
        chain = params["chain"]
        super().__init__(case, dict(params, pose=chain.get("pose", {"kind": "rotation", "degrees": 2.0}),
                                    jobs=params.get("jobs") or chain_specs(chain)))
        self.role = params.get("role", "mix")
        self.bucket = params.get("bucket")
        self.warps = params.get("warps", 1)
        self.spill_base = None
        if self.role != "eye":
            # Best-effort repeats write the warp output many times a frame
            self.strip_check = None

    # Jobs

    def repeat(self):
        """Appends the newest pyramid, flow, scatter and warps again, with fence waits on this repeat."""
        first = len(self.jobs)
        pyramid, flow_job, scatter_job, warp = self.jobs[1:5]
        self.jobs.append(dataclasses.replace(pyramid, wait=False, wait_value=0))
        self.jobs.append(dataclasses.replace(flow_job, wait_value=first + 1))
        self.jobs.append(dataclasses.replace(scatter_job, wait_value=first + 2))
        for _ in range(self.warps):
            self.jobs.append(dataclasses.replace(warp, wait_value=first + 3))

    def pipeline(self, chains: int):
        """Appends chains 1 to chains - 1 interleaved in the ring, so that the context always has
        a job of another chain queued on each unit. Group g holds the pyramid of chain g, the flow
        of chain g - 1, the scatter of g - 2 and the warps of g - 3, and each job waits only for
        the job before it in its own chain, which lies in an earlier group."""
        pyramid, flow_job, scatter_job, warp = self.jobs[1:5]
        stages = [pyramid, flow_job, scatter_job, warp]
        producer: dict[tuple[int, int], int] = {}
        for group in range(1, chains + 3):
            for stage, job in enumerate(stages):
                chain = group - stage
                if not 1 <= chain < chains:
                    continue
                copies = self.warps if stage == 3 else 1
                for _ in range(copies):
                    if stage == 0:
                        self.jobs.append(dataclasses.replace(job, wait=False, wait_value=0))
                    else:
                        self.jobs.append(dataclasses.replace(job, wait=True,
                                                             wait_value=self.fence_after(producer[chain, stage - 1])))
                producer[chain, stage] = len(self.jobs) - 1

    def fence_after(self, index: int) -> int:
        """FENCE once the job at ring index has retired, because signals retire in ring order."""
        return sum(job.signal for job in self.jobs[:index + 1])

    def flows(self, count: int):
        """Further copies of the flow job, each waiting only for the two pyramids, so that the
        context always has a flow job queued."""
        flow_job = self.jobs[2]
        for _ in range(count - 1):
            self.jobs.append(dataclasses.replace(flow_job))

    def first_warps(self):
        warp = self.jobs[4]
        for _ in range(self.warps - 1):
            self.jobs.append(dataclasses.replace(warp))

    def frame_offsets(self, plan: dict, first_frame: bool) -> list[int]:
        """Offsets from the frame's doorbell to the deadline of each job that the frame rings."""
        return [plan["pyramid"]] * (2 if first_frame else 1) + [plan["flow"], plan["scatter"], plan["warp"]]

    def chain_warp(self) -> model.WarpJob:
        return self.jobs[4]

    def set_deadlines(self, first: int, deadlines: list[int], interval: int = 0):
        for job, deadline in zip(self.jobs[first:], deadlines):
            job.deadline = deadline & model.TIME_MASK
            if isinstance(job, model.WarpJob):
                job.strip_interval = interval

    def spill(self):
        """A last warp whose output runs out of a fourth window half-way down, so it faults in mid-job."""
        warp = self.jobs[4]
        rows = warp.height // 2
        self.layout.gap()
        self.spill_base = model.round_up(self.layout.next, SPILL_ALIGN)
        self.spill_limit = self.spill_base + rows * warp.out_pitch - 1
        self.layout.next = self.spill_base + warp.height * warp.out_pitch
        self.jobs.append(dataclasses.replace(warp, out_base=self.spill_base, wait_value=len(self.jobs)))

    def windows(self) -> list[model.Window]:
        windows = super().windows()
        if self.spill_base is not None:
            windows.append(model.Window(self.spill_base, self.spill_limit, False, True))
        return windows

    # Registers

    def setup(self, program: model.Program):
        program.write(ctx_reg(self.ctx, model.CTX_SAVE_BASE_LO), self.save_base & 0xFFFF_FF00)
        program.write(ctx_reg(self.ctx, model.CTX_SAVE_BASE_HI), self.save_base >> 32)
        program.write(ctx_reg(self.ctx, model.CTX_FLOW_THRESHOLD), self.threshold)
        bucket = self.bucket or {}
        model.program_context(program, model.ContextSetup(
            ctx=self.ctx, ring_base=self.ring_base, ring_log2=self.ring_log2, fence_addr=self.fence_addr,
            windows=self.windows(), homography=self.homography, deadline_class=self.deadline_class,
            weight=self.params.get("weight", 1), read_quota=self.quota[0], write_quota=self.quota[1],
            bucket_enable=self.bucket is not None, bucket_rate=bucket.get("rate", 0),
            bucket_depth=bucket.get("depth", 0)))

    # Cycle estimates

    def work(self, latency: int) -> dict[str, int]:
        """Cycles of one repeat's pyramid, flow and scatter work at half the specified rates, with a few
        memory latencies for every segment because small frames are bound by latency."""
        pyramid, flow_job, scatter_job = self.jobs[1:4]
        levels = flow.level_sizes(flow.half_up(pyramid.width), flow.half_up(pyramid.height), pyramid.last_level + 1)
        pyramid_strips = sum(-(-height // 8) for _, height in levels)
        block_rows = sum(flow.blocks(width, height)[1]
                         for width, height in flow.level_sizes(flow_job.width, flow_job.height,
                                                               flow_job.top_level + 1))
        return {
            "pyramid": pyramid.width * pyramid.height // 2 + 3 * latency * pyramid_strips,
            "flow": 16 * flow_job.block_iterations() + 4 * latency * block_rows,
            "scatter": scatter_job.rows * (6 * scatter_job.columns + 2 * latency) + 4 * latency,
        }


class DepthChainContext(ChainContext, cases_depth.DepthContext):
    """An eye chain with a depth job on a depth surface of its own after the pyramids, and a
    scatter job that splats the flow's field with parallax from the depth job's block codes."""

    frame_jobs = 5

    def place_inputs(self, spec: dict) -> dict:
        return cases_depth.DepthContext.place_inputs(self, spec)

    def place_job(self, spec: dict, inputs: dict):
        if spec["kind"] == "splat":
            source = self.jobs[spec["source"]]
            inputs = {"field": self.fields[spec["source"]], "src_base": source.out_base,
                      "src_pitch": source.out_pitch}
        return cases_depth.DepthContext.place_job(self, spec, inputs)

    def chain_warp(self) -> model.WarpJob:
        return self.jobs[5]

    def repeat(self):
        first = len(self.jobs)
        pyramid, depth_job, flow_job, splat, warp = self.jobs[1:6]
        self.jobs.append(dataclasses.replace(pyramid, wait=False, wait_value=0))
        self.jobs.append(dataclasses.replace(depth_job, wait=False, wait_value=0))
        self.jobs.append(dataclasses.replace(flow_job, wait_value=first + 1))
        self.jobs.append(dataclasses.replace(splat, wait_value=first + 3))
        self.jobs.append(dataclasses.replace(warp, wait_value=first + 4))

    def frame_offsets(self, plan: dict, first_frame: bool) -> list[int]:
        offsets = super().frame_offsets(plan, first_frame)
        # The depth job is due with the flow, ahead of the scatter that reads its codes
        offsets.insert(-3, plan["flow"])
        return offsets

    def work(self, latency: int) -> dict[str, int]:
        saved = self.jobs
        self.jobs = [job for job in saved if not isinstance(job, cases_depth.DepthJob)]
        try:
            return super().work(latency)
        finally:
            self.jobs = saved


def chain_context(case, spec: dict) -> ChainContext:
    if "depth" not in spec:
        return ChainContext(case, spec)
    chain = spec["chain"]
    jobs = chain_specs(chain)
    splat = {"kind": "splat", "source": 3, "depth": 2, "phase": chain.get("phase", 128),
             "parallax": spec["parallax"], "wait": True, "wait_value": 4, "check": ["moves"]}
    jobs = jobs[:2] + [dict(spec["depth"], kind="depth", frame=chain["frame"])] + [
        dict(jobs[2], wait_value=2), splat, dict(jobs[4], field=4, wait_value=5)]
    return DepthChainContext(case, dict(spec, jobs=jobs))


def maxmin_shares(total: float, weights: dict[int, int], limits: dict[int, float]) -> dict[int, float]:
    """Weighted max-min shares of total, as the scheduling chapter states them and the testbench's
    bytes_maxmin computes them: a context whose limit lies below its share is held to its limit,
    and the rest is shared by weight among the others until no share passes its limit."""
    held: set[int] = set()
    while True:
        left = total - sum(limits[ctx] for ctx in held)
        free = sum(weight for ctx, weight in weights.items() if ctx not in held)
        shares = {ctx: limits[ctx] if ctx in held else left * weight / free for ctx, weight in weights.items()}
        over = {ctx for ctx in weights if ctx not in held and limits.get(ctx) and limits[ctx] < shares[ctx]}
        if not over:
            return shares
        held |= over


def eye_schedule(case, eyes: list[ChainContext], others: list[ChainContext], extra: int = 0) -> dict:
    """Offsets from an eye frame's doorbell to each job's deadline.

    Every eye segment is a deadline segment, so each job's deadline allows both eyes' work on
    that unit at half the specified rate, the wait for the best-effort holder and the jobs
    before it. A deadline scatter job can wait for a whole best-effort scatter job, and the
    warp strips follow the eye plan of the warp-only isolation cases. extra is added to the
    wait for the holder of each unit, for a holder that runs a whole deadline segment."""
    latency = case.worst_latency()
    eye = eyes[0]
    work = eye.work(latency)
    blocking = model.blocking_term(16, 16, latency) + 4 * latency + extra
    longest_scatter = max([c.work(latency)["scatter"] for c in others if c.role != "flow"] or [0])
    pyramid_due = 2 * len(eyes) * work["pyramid"] + blocking
    flow_due = pyramid_due + len(eyes) * work["flow"] + blocking
    scatter_due = flow_due + len(eyes) * work["scatter"] + longest_scatter + blocking
    warp = eye.chain_warp()
    strip = int(warp.width * warp.strip_rows / 2) + 2 * latency + 200
    interval = len(eyes) * strip
    first_strip = scatter_due + blocking + strip
    last = first_strip + (len(eyes) - 1) * strip + (warp.strips - 1) * interval
    check = last + latency + 400
    return {"pyramid": pyramid_due, "flow": flow_due, "scatter": scatter_due, "strip": strip,
            "interval": interval, "warp": first_strip, "check": check, "period": check + 200}


def scenario_isolation_chain(case):
    """Eyes run the chain each frame with deadlines on every segment while best-effort contexts
    repeat it, one of them floods with wide warp strips under a fast bucket and one faults in
    mid-job; an optional window measures the best-effort contexts' bytes and then aborts them."""
    import gen_case

    params = case.params
    program = case.program
    contexts = [chain_context(case, spec) for spec in params["chain_contexts"]]
    case.flow_contexts = contexts
    eyes = [c for c in contexts if c.role == "eye"]
    others = [c for c in contexts if c.role != "eye"]
    measure = params.get("measure")
    measured = set(measure["contexts"]) if measure else set()
    # Contexts ended by ABORT after the window instead of running to the end of their rings
    aborted = set(measure.get("abort", [])) if measure else set()
    # Contexts whose token bucket is committed when the window opens, after their first chain
    throttled = {c.ctx: c.params["window_bucket"] for c in others if "window_bucket" in c.params}
    # Flow contexts ring every job at once, because their first flow jobs can take longer than
    # the lead-in, and their fences are only printed when the window opens
    flows = {c.ctx for c in others if c.role == "flow"}
    staged = (measured | set(throttled)) - flows
    eye_spec = params["eyes"]
    plan = eye_schedule(case, eyes, others)

    # Best-effort chains
    for context in others:
        if context.role == "flow":
            context.flows(context.params.get("repeats", 1))
            assert len(context.jobs) < 1 << context.ring_log2
            continue
        context.first_warps()
        if context.role == "fault":
            for _ in range(context.params.get("repeats", 1) - 1):
                context.repeat()
            context.spill()
        else:
            context.pipeline(context.params.get("repeats", 1))
        assert len(context.jobs) < 1 << context.ring_log2

    # Eye frames at fixed times
    begin = params.get("settle", 3000) + 40 * len(contexts) + 400
    frames = eye_spec["frames"]
    if measure:
        frames = max(frames, -(-(measure.get("start_after", 0) + measure["window"]) // plan["period"]) + 1)
    starts = [begin + frame * plan["period"] for frame in range(frames)]
    for eye_index, eye in enumerate(eyes):
        for frame, start in enumerate(starts):
            if frame:
                eye.repeat()
            first = 0 if frame == 0 else len(eye.jobs) - eye.frame_jobs
            offsets = eye.frame_offsets(plan, frame == 0)
            offsets[-1] += eye_index * plan["strip"]
            eye.set_deadlines(first, [start + offset for offset in offsets], plan["interval"])
        assert len(eye.jobs) < 1 << eye.ring_log2, "ring too small for the eye frames"

    # Set-up and best-effort doorbells
    gen_case.prologue(program, case.variant)
    for context in contexts:
        context.setup(program)
    # A measured context rings its first chain alone and the rest when the window opens, so that
    # every context has its whole ring of work queued for the window
    first_repeat = {c.ctx: 3 if c.role == "flow" else 4 + c.warps for c in others}
    program.comment("best-effort doorbells")
    for context in others:
        tail = first_repeat[context.ctx] if context.ctx in staged else len(context.jobs)
        model.program_doorbell(program, context.ctx, tail)
    program.comment("eye frames every {period} cycles; pyramid, flow and scatter due {pyramid}, {flow} and "
                    "{scatter} cycles after the doorbell, first strip {warp}, strips every {interval}".format(**plan))
    assert program.cycle < begin

    events = []
    for frame, start in enumerate(starts):
        events.append((start, 1, "frame", frame))
        events.append((start + plan["check"], 2, "check", frame))
    if measure:
        opened = begin + measure.get("start_after", 0)
        events.append((opened, 0, "bytes_start", 0))
        events.append((opened + measure["window"], 0, "bytes_within", 0))

    tails = {eye.ctx: 0 for eye in eyes}
    for time, _, action, frame in sorted(events, key=lambda event: event[:2]):
        program.wait_until(time)
        if action == "frame":
            program.comment(f"eye frame {frame}")
            for eye in eyes:
                tails[eye.ctx] = eye.frame_jobs + 1 if frame == 0 else tails[eye.ctx] + eye.frame_jobs
                model.program_doorbell(program, eye.ctx, tails[eye.ctx])
        elif action == "check":
            program.comment(f"eye frame {frame} complete")
            for eye in eyes:
                program.read(ctx_reg(eye.ctx, model.CTX_FENCE), eye.frame_jobs * (frame + 1) + 1)
                program.read(ctx_reg(eye.ctx, model.CTX_MISS_COUNT), 0)
                program.frame(eye.ctx)
        elif action == "bytes_start":
            program.comment("first chains complete, the other chains rung, measurement window opens")
            for ctx in sorted(staged):
                program.read(ctx_reg(ctx, model.CTX_FENCE), first_repeat[ctx])
            for ctx in sorted(flows):
                program.report(f"{case.name}_start_ctx{ctx}_fence", ctx_reg(ctx, model.CTX_FENCE))
            for ctx, bucket in sorted(throttled.items()):
                program.write(ctx_reg(ctx, model.CTX_BUCKET_RATE), bucket["rate"])
                program.write(ctx_reg(ctx, model.CTX_BUCKET_DEPTH), bucket["depth"])
                program.write(ctx_reg(ctx, model.CTX_CLASS), 2)
                model.program_commit(program, ctx)
            for context in others:
                if context.ctx in staged:
                    model.program_doorbell(program, context.ctx, len(context.jobs))
            program.bytes_start()
        elif action == "bytes_within":
            program.comment(f"bytes over {measure['window']} cycles, with work still queued in every measured ring")
            weights = {c.ctx: max(c.params.get("weight", 1), 1) for c in others if c.ctx in measured}
            if measure.get("report_only"):
                program.bytes_report(case.name, sorted(measured))
            elif measure.get("weighted"):
                program.bytes_share(measure.get("percent", 10), dict(sorted(weights.items())))
                if "unit_limits" in measure:
                    limits = {int(ctx): value for ctx, value in measure["unit_limits"].items()}
                    program.lines.append(f"bytes_maxmin {measure.get('percent', 10)} " + " ".join(
                        f"{ctx} {weight} {limits.get(ctx, 0)}" for ctx, weight in sorted(weights.items())))
            else:
                program.bytes_within(measure.get("percent", 10), measure["contexts"])
            for ctx in sorted(measured):
                program.report(f"{case.name}_window_ctx{ctx}_fence", ctx_reg(ctx, model.CTX_FENCE))
            for ctx in sorted(measured):
                program.read(ctx_reg(ctx, model.CTX_STATUS), model.STATE_RUN | model.STATUS_JOBS, 0x103)
            for ctx in sorted(aborted):
                program.write(ctx_reg(ctx, model.CTX_CONTROL), model.CONTROL_ENABLE | model.CONTROL_ABORT)

    # Completion
    latency = case.worst_latency()
    # An aborted context only drains, so its unstarted jobs add nothing to the budget
    budget = sum(context.budget() for context in contexts if context.ctx not in aborted) + 100_000
    program.comment("completion")
    for context in others:
        ctx = context.ctx
        if context.role == "fault":
            program.poll(ctx_reg(ctx, model.CTX_STATUS), model.STATE_STOPPED, 3, budget)
            program.read(ctx_reg(ctx, model.CTX_FAULT_CAUSE), model.FAULT_WINDOW_WR, 0xF)
            program.read(ctx_reg(ctx, model.CTX_FAULT_ADDR_LO), context.spill_base & 0xFFFF_FFFF, 0xFFF0_0000)
            program.read(ctx_reg(ctx, model.CTX_FAULT_ADDR_HI), context.spill_base >> 32, 0xFF)
            program.read(ctx_reg(ctx, model.CTX_FENCE), len(context.jobs) - 1)
            program.read(ctx_reg(ctx, model.CTX_EVENT), model.EVENT_FAULT | model.EVENT_STOPPED,
                         model.EVENT_FAULT | model.EVENT_STOPPED)
        elif ctx in aborted:
            program.poll(ctx_reg(ctx, model.CTX_STATUS), model.STATE_STOPPED, 3, budget)
            program.read(ctx_reg(ctx, model.CTX_FAULT_CAUSE), model.FAULT_NONE, 0xF)
        else:
            model.program_wait_fence(program, ctx, len(context.jobs), budget)
    model.program_wait_idle(program, budget)

    boostable = model.boostable([context.role == "eye" for context in contexts])
    for context in contexts:
        ctx = context.ctx
        if context.role != "fault" and ctx not in aborted:
            program.read(ctx_reg(ctx, model.CTX_STATUS), 0, model.STATUS_JOBS)
            program.read(ctx_reg(ctx, model.CTX_FAULT_CAUSE), model.FAULT_NONE, 0xF)
            program.read(ctx_reg(ctx, model.CTX_MISS_COUNT), 0)
        if context.role == "eye":
            program.read(ctx_reg(ctx, model.CTX_EVENT), 0, model.EVENT_MISS | model.EVENT_FAULT)
        context.add_memory(case.memory)
        fence = len(context.jobs) if context.role != "fault" and ctx not in aborted else None
        # An aborted flow context may not have finished its first flow job, so its surfaces are not compared
        if not (context.role == "flow" and ctx in aborted):
            context.add_expected(case.expect, fence)
        case.config_extra += context.config(boostable)
    end = max(time for time, *_ in events)
    case.max_cycles = end + 3 * budget + 20 * latency


# ASW_MV


def mv_context(case, spec: dict):
    gen = cases_scatter.generator(case)
    if "depth" in spec:
        context = DepthStreamContext(spec, case.rng, gen)
    else:
        context = cases_scatter.ScatterContext(spec, case.rng, gen)
        context.frame_jobs = 2
    context.role = spec.get("role", "mix")
    return context


class DepthStreamContext(cases_scatter.ScatterContext):
    """An ASW_MV eye whose frame runs a depth job on a depth surface of its own, then a
    scatter job with parallax from the block codes, then the stream warp. The code surface
    and the depth surface follow the scattered field inside its read-write window, because
    the other three windows are taken."""

    frame_jobs = 3

    def __init__(self, params: dict, rng, gen):
        super().__init__(params, rng, gen)
        spec = params["depth"]
        width, height = 8 * self.columns, 8 * self.rows
        self.depth_fmt = depth.FORMAT_NAMES[spec.get("format", "d16")]
        self.projection = cases_depth.projection_of(spec.get("projection"))
        samples = cases_depth.scene_samples(spec.get("scene", {}), rng, width, height, self.depth_fmt,
                                            self.projection)
        self.codes = depth.depth_codes(samples, width, height, self.depth_fmt, self.projection)
        allocator = self.warp.allocator
        self.code_pitch = depth.code_pitch(width)
        code_span = depth.code_span(width, height, self.code_pitch)
        self.code_base = allocator.take(code_span)
        self.code_canary = (cases_flow.OUTPUT_CANARY | (self.ctx << 20)
                            | np.arange(code_span // 4, dtype=np.uint32)).astype(np.uint32)
        self.surface_pitch = depth.surface_pitch(width, self.depth_fmt)
        self.surface_words = depth.surface_words(samples, self.depth_fmt, self.surface_pitch)
        self.surface_base = allocator.take(4 * len(self.surface_words))

        settings = params["parallax"]
        tx, ty, tz = settings["t"]
        self.parallax = scatter.Parallax(tx=round(16 * tx), ty=round(16 * ty), tz=round(16 * tz),
                                         focal=round(16 * settings["f"]), cx=round(16 * width / 2),
                                         cy=round(16 * height / 2), motion=True)
        self.depth_jobs: list[cases_depth.DepthJob] = []

    def depth_job(self, deadline: int):
        job = cases_depth.DepthJob(
            width=8 * self.columns, height=8 * self.rows, fmt=self.depth_fmt,
            reversed_z=self.projection.reversed_z, src_base=self.surface_base, src_pitch=self.surface_pitch,
            dst_base=self.code_base, dst_pitch=self.code_pitch, proj_a=self.projection.a,
            proj_b=self.projection.b, proj_negative=self.projection.negative, deadline=deadline)
        self.depth_jobs.append(job)
        self.descriptors.append(job)

    def job(self, phase: int, destination: int = 0, **fields):
        """The scatter job of the frame, with parallax from the codes of the depth job before it."""
        words, _ = scatter.scatter_parallax(self.field, phase, self.codes, self.parallax)
        assert np.any(words & 0xFF_FFFF), "no block moves"
        job = scatter.ScatterJob(
            columns=self.columns, rows=self.rows, phase=phase, src_base=self.src_base,
            src_pitch=self.src_pitch, dst_base=self.dst_bases[destination], dst_pitch=self.dst_pitch,
            depth_base=self.code_base, depth_pitch=self.code_pitch, depth_enable=True,
            parallax=self.parallax, wait=True, wait_value=self.fences(), **fields)
        run = cases_scatter.ScatterRun(job, destination, words)
        self.runs.append(run)
        self.descriptors.append(job)
        self.dst_expected[destination] = words
        return run

    def windows(self) -> list[model.Window]:
        windows = super().windows()
        scattered = windows[3]
        windows[3] = model.Window(scattered.base, self.surface_base + 4 * len(self.surface_words) - 1, True, True)
        return windows

    def add_memory(self, memory: model.MemoryImage):
        super().add_memory(memory)
        memory.add(self.code_base, self.code_canary)
        memory.add(self.surface_base, self.surface_words)

    def add_expected(self, expect: model.MemoryImage, fence_value: int | None):
        super().add_expected(expect, fence_value)
        expect.add(self.code_base, depth.code_words(self.codes, self.code_pitch, self.code_canary))

    def depth_work(self, latency: int) -> int:
        """Cycles of one depth job at half the specified beat a clock, with a few memory latencies a block row."""
        return self.rows * (2 * 8 * self.columns + 4 * latency) + 4 * latency

    def budget(self, latency: int) -> int:
        return super().budget(latency) + sum(cases_depth.depth_cycles(job, latency) for job in self.depth_jobs)


def mv_setup(context) -> model.ContextSetup:
    setup = context.setup()
    bucket = context.params.get("bucket")
    if bucket:
        setup = dataclasses.replace(setup, bucket_enable=True, bucket_rate=bucket["rate"], bucket_depth=bucket["depth"])
    return setup


def scenario_isolation_stream(case):
    """ASW_MV: eyes scatter their application vectors and stream the warp of each frame, with
    deadlines on every segment, while best-effort contexts repeat scatter and warp to memory, one
    of them floods with wide warp strips under a fast bucket and one faults in mid-warp."""
    import cases_stream
    import gen_case

    params = case.params
    program = case.program
    latency = case.worst_latency()
    contexts = [mv_context(case, spec) for spec in params["mv_contexts"]]
    case.scatter_list = contexts
    eyes = [c for c in contexts if c.role == "eye"]
    others = [c for c in contexts if c.role != "eye"]
    strip_rows = eyes[0].warp.strip_rows
    frames = params["eyes"]["frames"]

    # Best-effort repeats of scatter, then the warps that read its field
    for context in others:
        for _ in range(context.params.get("repeats", 1)):
            context.job(128)
            scattered = context.fences()
            for _ in range(context.params.get("warps", 1)):
                context.warp_job(0, wait=True, wait_value=scattered)
        if context.role == "fault":
            warp = context.warp
            context.warp_job(0, wait=True, wait_value=context.fences(),
                             out_base=warp.out_base + warp.height // 2 * warp.out_pitch)

    # Eye deadlines
    def scatter_work(context) -> int:
        return context.rows * (6 * context.columns + 2 * latency) + 4 * latency

    eye = eyes[0]
    pixels = eye.warp.width * strip_rows
    blocking = model.blocking_term(16, 16, latency) + 4 * latency
    # Eyes with depth run their depth jobs first, and only the eyes use the depth unit
    depth_due = 0
    if isinstance(eye, DepthStreamContext):
        depth_due = sum(c.depth_work(latency) for c in eyes) + blocking
    scatter_due = (depth_due + len(eyes) * scatter_work(eye) + max([scatter_work(c) for c in others] or [0])
                   + blocking)
    allowance = cases_stream.stream_allowance(case, pixels, 0)
    interval = len(eyes) * allowance
    first_strip = scatter_due + blocking + allowance
    strips = -(-eye.warp.height // strip_rows)
    check = first_strip + (len(eyes) - 1) * allowance + (strips - 1) * interval + latency + 400
    period = check + 200

    expect = cases_stream.StreamExpect()
    begin = params.get("settle", 3000) + 40 * len(contexts) + 400
    starts = [begin + frame * period for frame in range(frames)]
    for index, eye in enumerate(eyes):
        channel = eye.params.get("channel", index)
        for frame, start in enumerate(starts):
            if depth_due:
                eye.depth_job(start + depth_due)
            eye.job(128, deadline=start + scatter_due)
            run = eye.warp_job(0, wait=True, wait_value=eye.fences(), to_stream=True, channel=channel,
                               deadline=start + first_strip + index * allowance,
                               interval=interval)
            run.writes_output = False
            expect.add(channel, "exact", model.to_stream(run.expected, eye.warp.fmt), strip_rows)
    cases_stream.sink_config(case, expect, 2, 0xF, params.get("tready_backpressure", 0))

    gen_case.prologue(program, case.variant)
    program.write(model.REG_STREAM_WATCHDOG, cases_stream.QUIET_WATCHDOG)
    for context in contexts:
        model.program_context(program, mv_setup(context))
    program.comment("best-effort doorbells")
    for context in others:
        model.program_doorbell(program, context.ctx, len(context.descriptors))
    depth_note = f"depth due {depth_due} cycles and " if depth_due else ""
    program.comment(f"eye frames every {period} cycles; {depth_note}scatter due {scatter_due} cycles after the "
                    f"doorbell, first strip {first_strip}, strips every {interval}")
    for frame, start in enumerate(starts):
        program.wait_until(start)
        program.comment(f"eye frame {frame}")
        for eye in eyes:
            model.program_doorbell(program, eye.ctx, eye.frame_jobs * (frame + 1))
        program.wait_until(start + check)
        for eye in eyes:
            program.read(ctx_reg(eye.ctx, model.CTX_FENCE), eye.frame_jobs * (frame + 1))
            program.read(ctx_reg(eye.ctx, model.CTX_MISS_COUNT), 0)

    budget = sum(context.budget(latency) for context in contexts)
    program.comment("completion")
    for context in contexts:
        ctx = context.ctx
        if context.role == "fault":
            program.poll(ctx_reg(ctx, model.CTX_STATUS), model.STATE_STOPPED, 3, budget)
            program.read(ctx_reg(ctx, model.CTX_FAULT_CAUSE), model.FAULT_WINDOW_WR, 0xF)
            program.read(ctx_reg(ctx, model.CTX_FENCE), context.fences() - 1)
        else:
            model.program_wait_fence(program, ctx, context.fences(), budget)
    model.program_wait_idle(program, budget)
    for context in contexts:
        if context.role != "fault":
            program.read(ctx_reg(context.ctx, model.CTX_FAULT_CAUSE), model.FAULT_NONE, 0xF)
            program.read(ctx_reg(context.ctx, model.CTX_MISS_COUNT), 0)
            # The faulting warp rewrites part of its own output, so that context's surfaces are not compared
            context.add_expected(case.expect, context.fences())
        context.add_memory(case.memory)
        case.config_extra += [line for line in context.config_lines(True) if not line.startswith("strip_check")]
    for index, eye in enumerate(eyes):
        program.lines.append(f"stream_count {eye.params.get('channel', index)} {frames * strips}")
    program.read(model.REG_IRQ_STATUS, 0, cases_stream.IRQ_STREAM_WATCHDOG)
    case.max_cycles = starts[-1] + period + 3 * budget


SCENARIOS = {"isolation_chain": scenario_isolation_chain, "isolation_stream": scenario_isolation_stream}
