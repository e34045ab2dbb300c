"""Pyramid and flow jobs, their memory images and scenarios for the top-level cases."""

from __future__ import annotations

import dataclasses

import numpy as np

import asw_flow_model as flow
import asw_model as model
import asw_scatter_model as scatter
from asw_model import ctx_reg

JOB_PYRAMID = 1
JOB_FLOW = 2
REGION = 0x0400_0000
GUARD = 0x1000
FAR_DEADLINE = 1 << 40
FAR_INTERVAL = 1 << 20
OUTPUT_CANARY = 0xC300_0000
SCRATCH_CANARY = 0x3C00_0000
LUMA_CANARY = 0xA5


# Descriptors


@dataclasses.dataclass
class Common:
    wait: bool = False
    wait_value: int = 0
    signal: bool = True
    irq: bool = False
    deadline: int = FAR_DEADLINE

    def header(self, job_type: int) -> list[int]:
        words = [0] * model.DESC_WORDS
        words[0] = job_type | (self.wait << 4) | (self.signal << 5) | (self.irq << 6)
        words[1] = self.wait_value & 0xFFFF_FFFF
        words[2] = self.deadline & 0xFFFF_FFFF
        words[3] = (self.deadline >> 32) & 0xFFFF_FFFF
        return words


@dataclasses.dataclass
class PyramidJob(Common):
    width: int = 0
    height: int = 0
    fmt: int = model.FMT_RGBA8
    last_level: int = 3
    src_base: int = 0
    src_pitch: int = 0
    pyramid_base: int = 0

    def words(self) -> list[int]:
        words = self.header(JOB_PYRAMID)
        words[8] = self.width | (self.height << 16)
        words[9] = self.fmt | (self.last_level << 4)
        words[10], words[11] = self.src_base & 0xFFFF_FFFF, self.src_base >> 32
        words[12] = self.src_pitch
        words[13], words[14] = self.pyramid_base & 0xFFFF_FFFF, self.pyramid_base >> 32
        return words

    def segments(self) -> int:
        """One segment for each strip of 8 output rows of each level built."""
        return sum(-(-self.height // (1 << (level + 4))) for level in range(self.last_level + 1))


@dataclasses.dataclass
class FlowJob(Common):
    width: int = 0
    height: int = 0
    top_level: int = 3
    newest_base: int = 0
    older_base: int = 0
    scratch_base: int = 0
    out_base: int = 0
    out_pitch: int = 0

    def words(self) -> list[int]:
        words = self.header(JOB_FLOW)
        words[8] = self.width | (self.height << 16)
        words[9] = self.top_level << 4
        words[10], words[11] = self.newest_base & 0xFFFF_FFFF, self.newest_base >> 32
        words[12], words[13] = self.older_base & 0xFFFF_FFFF, self.older_base >> 32
        words[14], words[15] = self.scratch_base & 0xFFFF_FFFF, self.scratch_base >> 32
        words[16], words[17] = self.out_base & 0xFFFF_FFFF, self.out_base >> 32
        words[18] = self.out_pitch
        return words

    def segments(self) -> int:
        """One segment for each block row of each level."""
        return sum(flow.blocks(width, height)[1]
                   for width, height in flow.level_sizes(self.width, self.height)[:self.top_level + 1])

    def block_iterations(self) -> int:
        total = 0
        for width, height in flow.level_sizes(self.width, self.height)[:self.top_level + 1]:
            blocks_wide, blocks_high = flow.blocks(width, height)
            total += blocks_wide * blocks_high * flow.ITERATIONS
        return total


# Frames


def make_frames(scene: dict, width: int, height: int, fmt: int, rng: np.random.Generator):
    """Full-resolution colour frames (newest, older) of a scene."""
    kind = scene.get("kind", "texture")
    if kind == "noise":
        frame = rng.integers(0, 1 << 32, (height, width), dtype=np.uint64).astype(np.uint32)
        if "white" in scene:
            # Full-scale texels, whose RGB10A2 luma is 256 before saturation
            left, top, right, bottom = scene["white"]
            frame[top:bottom, left:right] = 0xFFFF_FFFF
        return frame, frame
    if kind == "unrelated":
        # Two textures with nothing in common, which drive vectors into their clamps
        return (flow.texture_frame(flow.random_texture(rng), width, height, fmt=fmt),
                flow.texture_frame(flow.random_texture(rng), width, height, fmt=fmt))
    texture = flow.random_texture(rng)
    shift = tuple(scene.get("shift", (0.0, 0.0)))
    older = flow.texture_frame(texture, width, height, fmt=fmt)
    newest = flow.texture_frame(texture, width, height, shift=shift, fmt=fmt)
    if kind == "texture":
        return newest, older
    if kind == "flat":
        # One colour over a rectangle of both frames
        left, top, right, bottom = scene["rect"]
        colour = older[(top + bottom) // 2, (left + right) // 2]
        for frame in (newest, older):
            frame[top:bottom, left:right] = colour
        return newest, older
    if kind == "object":
        # A square of another texture over the background, moved by motion between the frames
        size = scene["size"]
        left, top = scene["at"]
        move_x, move_y = scene["motion"]
        patch = flow.texture_frame(flow.random_texture(rng, shortest=6.0, longest=48.0, contrast=0.3),
                                   size, size, fmt=fmt)
        older[top:top + size, left:left + size] = patch
        newest[top + move_y:top + move_y + size, left + move_x:left + move_x + size] = patch
        return newest, older
    raise ValueError(f"unknown scene {kind}")


# Contexts


class Layout:
    def __init__(self, base: int):
        self.next = base

    def take(self, size: int) -> int:
        base = model.round_up(self.next, model.ALIGN)
        self.next = base + model.round_up(size, model.ALIGN)
        return base

    def gap(self):
        self.next = model.round_up(self.next, GUARD) + GUARD


class FlowContext:
    """One context's ring, save area and surfaces. Three windows cover the ring, fence and
    save area (rw), the job inputs (r) and the job outputs (rw), each exactly."""

    def __init__(self, case, params: dict):
        self.case = case
        self.params = params
        self.ctx = params["ctx"]
        self.rng = case.rng
        self.deadline_class = params.get("class", "best_effort") == "deadline"
        self.threshold = params.get("threshold", 0)
        self.quota = params.get("quota", [16, 8])
        self.ring_log2 = params.get("ring_log2", 3)
        layout = Layout(REGION * (self.ctx + 1))
        self.ring_base = layout.take((1 << self.ring_log2) * model.DESC_BYTES)
        self.fence_addr = layout.take(model.ALIGN)
        self.save_base = layout.take(flow.SAVE_BYTES)
        self.control_end = layout.next
        layout.gap()
        self.inputs_base = layout.next
        self.jobs: list = []
        self.levels: dict[int, tuple[int, list[np.ndarray]]] = {}
        self.fields: dict[int, np.ndarray] = {}
        self.layout = layout
        self.homography = model.IDENTITY
        self.strip_check = None
        self.expected: list[tuple[int, np.ndarray, np.ndarray | None]] = []
        self.initial: list[tuple[int, np.ndarray]] = []

        # Inputs first, then every output, so each group is one window
        specs = params["jobs"]
        self.inputs: list[dict] = []
        for spec in specs:
            self.inputs.append(self.place_inputs(spec))
        self.inputs_end = layout.next
        layout.gap()
        self.outputs_base = layout.next
        for spec, inputs in zip(specs, self.inputs):
            self.jobs.append(self.place_job(spec, inputs))
        self.outputs_end = layout.next

    # Inputs

    def place_inputs(self, spec: dict) -> dict:
        if "same_as" in spec:
            return self.inputs[spec["same_as"]]
        if spec["kind"] in ("scatter", "warp") or "from_pyramids" in spec:
            return {}
        fmt = model.FORMAT_NAMES[spec.get("format", "rgba8")]
        width, height = spec["frame"]
        if "pair_of" in spec:
            # The other frame of an earlier pyramid job's scene
            newest, older = self.inputs[spec["pair_of"]]["frames"]
        else:
            newest, older = make_frames(spec.get("scene", {}), width, height, fmt, self.rng)
        if spec["kind"] == "pyramid":
            frame = older if spec.get("take") == "older" else newest
            pitch = model.tiled_pitch(width)
            words = model.tiled_words(frame, pitch, self.rng)
            base = self.layout.take(len(words) * 4)
            self.initial.append((base, words))
            return {"fmt": fmt, "frame": frame, "frames": (newest, older), "src_base": base, "src_pitch": pitch}
        levels = {}
        for name, frame in (("newest", newest), ("older", older)):
            luma = flow.pyramid(frame, fmt)
            words, _ = flow.pyramid_words(luma)
            base = self.layout.take(len(words) * 4)
            self.initial.append((base, words))
            levels[name] = (base, luma)
        return {"levels": levels, "frames": (newest, older)}

    # Outputs and descriptors

    def place_job(self, spec: dict, inputs: dict) -> Common:
        common = {key: spec[key] for key in ("wait", "wait_value", "signal", "irq") if key in spec}
        common["deadline"] = FAR_DEADLINE + spec.get("deadline", 0)
        if spec.get("late"):
            # Due at time 0, so every segment of the job completes late
            common["deadline"] = 0
        if spec["kind"] == "pyramid":
            width, height = spec["frame"]
            last_level = spec.get("last_level", 3)
            width0, height0 = flow.half_up(width), flow.half_up(height)
            levels = flow.pyramid(inputs["frame"], inputs["fmt"], last_level)
            words, masks = flow.pyramid_words(levels)
            base = self.layout.take(len(words) * 4)
            self.initial.append((base, np.where(masks != 0, np.uint32(LUMA_CANARY * 0x0101_0101), 0)
                                 .astype(np.uint32)))
            self.expected.append((base, words, masks))
            self.levels[len(self.jobs)] = (base, levels)
            return PyramidJob(width=width, height=height, fmt=inputs["fmt"], last_level=last_level,
                              src_base=inputs["src_base"], src_pitch=inputs["src_pitch"], pyramid_base=base,
                              **common)

        if spec["kind"] == "scatter":
            return self.place_scatter(spec, common)
        if spec["kind"] == "warp":
            return self.place_warp(spec, common)

        if "from_pyramids" in spec:
            newest_job, older_job = spec["from_pyramids"]
            newest_base, newest = self.levels[newest_job]
            older_base, older = self.levels[older_job]
            width, height = self.jobs[newest_job].width, self.jobs[newest_job].height
        else:
            width, height = spec["frame"]
            newest_base, newest = inputs["levels"]["newest"]
            older_base, older = inputs["levels"]["older"]
        width0, height0 = flow.half_up(width), flow.half_up(height)
        top = spec.get("top_level", 3)
        result = flow.flow(newest, older, top, self.threshold)
        self.check_scene(spec, result)

        scratch_span = flow.scratch_span(width0, height0)
        scratch_base = self.layout.take(scratch_span)
        self.initial.append((scratch_base, SCRATCH_CANARY | np.arange(scratch_span // 4, dtype=np.uint32)))
        for level, (offset, pitch) in flow.scratch_layout(width0, height0).items():
            if level <= top:
                self.expect_rows(scratch_base + offset, pitch, result.scratch(level))

        blocks_wide, blocks_high = flow.blocks(width0, height0)
        out_pitch = flow.field_pitch(blocks_wide) + spec.get("extra_pitch", 0)
        out_span = (blocks_high - 1) * out_pitch + blocks_wide * 4
        out_base = self.layout.take(out_span)
        self.initial.append((out_base, OUTPUT_CANARY | (self.ctx << 20) | np.arange(out_span // 4, dtype=np.uint32)))
        self.expect_rows(out_base, out_pitch, result.output)
        self.fields[len(self.jobs)] = result.output
        return FlowJob(width=width0, height=height0, top_level=top, newest_base=newest_base, older_base=older_base,
                       scratch_base=scratch_base, out_base=out_base, out_pitch=out_pitch, **common)

    def place_scatter(self, spec: dict, common: dict) -> scatter.ScatterJob:
        source_index = spec["source"]
        source = self.jobs[source_index]
        field = self.fields[source_index]
        rows, columns = field.shape
        pitch = flow.field_pitch(columns)
        span = scatter.field_span(columns, rows, pitch)
        base = self.layout.take(span)
        self.initial.append((base, OUTPUT_CANARY | (self.ctx << 20) | np.arange(span // 4, dtype=np.uint32)))
        destination = scatter.scatter(field, spec["phase"])
        self.expect_rows(base, pitch, destination)
        self.fields[len(self.jobs)] = destination
        return scatter.ScatterJob(columns=columns, rows=rows, phase=spec["phase"], src_base=source.out_base,
                                  src_pitch=source.out_pitch, dst_base=base, dst_pitch=pitch, **common)

    def place_warp(self, spec: dict, common: dict) -> model.WarpJob:
        import gen_case

        colour = self.inputs[spec["colour_of"]]
        field_index = spec["field"]
        field_job = self.jobs[field_index]
        height, width = colour["frame"].shape
        self.homography = gen_case.make_pose(self.params["pose"], self.rng, width, height)
        strip_rows = spec.get("strip_rows", 16)
        pitch = model.linear_pitch(width)
        span = model.linear_span(width, height, pitch)
        base = self.layout.take(span)
        self.initial.append((base, OUTPUT_CANARY | (self.ctx << 20) | np.arange(span // 4, dtype=np.uint32)))
        pixels = model.warp_frame(colour["frame"], colour["fmt"], self.fields[field_index], self.homography, strip_rows)
        self.expect_rows(base, pitch, pixels)
        self.strip_check = f"strip_check {self.ctx} {base:x} {pitch:x} {width:x} {height:x} {strip_rows:x}"
        return model.WarpJob(width=width, height=height, fmt=colour["fmt"], strip_rows=strip_rows,
                             src_base=colour["src_base"], src_pitch=colour["src_pitch"], field_base=field_job.dst_base,
                             field_pitch=field_job.dst_pitch, out_base=base, out_pitch=pitch,
                             strip_interval=FAR_INTERVAL, **common)

    def expect_rows(self, base: int, pitch: int, field: np.ndarray):
        for row, words in enumerate(field):
            self.expected.append((base + row * pitch, words, None))

    def check_scene(self, spec: dict, result: flow.FlowResult):
        """The model's own reading of the scene: an object's blocks in the newest frame carry its motion."""
        scene = spec.get("scene", {})
        if scene.get("check_clamps"):
            # The case must reach the upsampling clamp and a level-0 vector of -2048
            starts = [np.abs(np.stack(level.start)).max() for level in result.levels.values()]
            level0 = result.levels[0]
            assert max(starts) >= 2047 and min(level0.dx.min(), level0.dy.min()) == -2048, starts
        if scene.get("kind") != "object" or not scene.get("check_edge"):
            return
        size = scene["size"]
        left, top = scene["at"]
        move_x, move_y = scene["motion"]
        vx, vy = flow.output_vectors(result.output)
        # Blocks inside the object where it lies in the newest frame, leading edge included
        first_x, last_x = (left + move_x) // 8 + 1, (left + move_x + size) // 8 - 2
        first_y, last_y = (top + move_y) // 8 + 1, (top + move_y + size) // 8 - 2
        inside_x = vx[first_y:last_y + 1, first_x:last_x + 1]
        inside_y = vy[first_y:last_y + 1, first_x:last_x + 1]
        leading = vx[first_y:last_y + 1, last_x] if move_x > 0 else vx[first_y:last_y + 1, first_x]
        tolerance = scene.get("tolerance", 1.0)
        assert abs(np.median(inside_x) - move_x) <= tolerance and abs(np.median(inside_y) - move_y) <= tolerance, \
            (np.median(inside_x), np.median(inside_y))
        assert abs(np.median(leading) - move_x) <= tolerance, np.median(leading)

    # Registers and memory

    def windows(self) -> list[model.Window]:
        return [
            model.Window(self.ring_base, self.control_end - 1, True, True),
            model.Window(self.inputs_base, self.inputs_end - self.params.get("trim_inputs", 0) - 1, True, False),
            model.Window(self.outputs_base, self.outputs_end - 1, True, True),
        ]

    def setup(self, program: model.Program):
        # SAVE_BASE and FLOW_THRESHOLD are shadowed, so the context reset inside the set-up loads them
        program.write(ctx_reg(self.ctx, model.CTX_SAVE_BASE_LO), self.save_base & 0xFFFF_FF00)
        program.write(ctx_reg(self.ctx, model.CTX_SAVE_BASE_HI), self.save_base >> 32)
        program.write(ctx_reg(self.ctx, model.CTX_FLOW_THRESHOLD), self.threshold)
        model.program_context(program, model.ContextSetup(
            ctx=self.ctx, ring_base=self.ring_base, ring_log2=self.ring_log2, fence_addr=self.fence_addr,
            windows=self.windows(), homography=self.homography, deadline_class=self.deadline_class,
            weight=self.params.get("weight", 1),
            read_quota=self.quota[0], write_quota=self.quota[1]))

    def add_memory(self, memory: model.MemoryImage):
        memory.add(self.ring_base, model.ring_words([job.words() for job in self.jobs], self.ring_log2))
        for base, words in self.initial:
            memory.add(base, words)

    def add_expected(self, expect: model.MemoryImage, fence: int | None):
        for base, words, masks in self.expected:
            expect.add(base, words, masks)
        if fence is not None:
            expect.add(self.fence_addr, [fence])

    def config(self, boostable: bool) -> list[str]:
        lines = [f"window {self.ctx} {index} {window.base:x} {window.limit:x} {window.perm()}"
                 for index, window in enumerate(self.windows())]
        quota = model.memory_quota(self.quota, self.deadline_class, boostable)
        lines.append(f"quota {self.ctx} {quota[0]} {quota[1]}")
        if self.strip_check:
            lines.append(self.strip_check)
        if "error_inputs" in self.params:
            lines.append(f"error_region {self.inputs_end - self.params['error_inputs']:x} {self.inputs_end - 1:x} rd")
        return lines

    def misses(self) -> int:
        """Late segments, one for each segment of a job that is due at time 0."""
        if not self.deadline_class:
            return 0
        return sum(job.segments() for job, spec in zip(self.jobs, self.params["jobs"]) if spec.get("late"))

    def budget(self) -> int:
        """Generous cycle budget of all jobs: 24 clocks a block iteration, one a full-resolution
        pyramid pixel, and the warp and scatter models' own budgets."""
        total = 20_000
        for job in self.jobs:
            if isinstance(job, FlowJob):
                total += 24 * job.block_iterations()
            elif isinstance(job, PyramidJob):
                total += job.width * job.height
            elif isinstance(job, scatter.ScatterJob):
                total += scatter.scatter_cycles(job.columns, job.rows)
            else:
                total += model.warp_cycles(job.width, job.height)
        return total


# Scenario


def flow_contexts(case) -> list[FlowContext]:
    if not hasattr(case, "flow_contexts"):
        case.flow_contexts = [FlowContext(case, spec) for spec in case.params["flow_contexts"]]
    return case.flow_contexts


def scenario_flow_steps(case):
    """Runs the case's steps, then waits for every context's last fence and checks the memory."""
    import gen_case

    program = case.program
    contexts = {context.ctx: context for context in flow_contexts(case)}
    budget = sum(context.budget() for context in contexts.values())
    signalled = {ctx: 0 for ctx in contexts}
    tails = {ctx: 0 for ctx in contexts}

    def setup_all():
        gen_case.prologue(program, case.variant)
        for context in contexts.values():
            context.setup(program)

    def signals(context: FlowContext, first: int, last: int) -> int:
        return sum(job.signal for job in context.jobs[first:last])

    setup_all()
    steps = case.params.get("steps") or [["doorbell", ctx, len(context.jobs)] for ctx, context in contexts.items()]
    for step in steps:
        action, *args = step
        if action == "doorbell":
            ctx, tail = args
            signalled[ctx] += signals(contexts[ctx], tails[ctx], tail)
            tails[ctx] = tail
            model.program_doorbell(program, ctx, tail)
        elif action == "wait":
            program.wait(args[0])
        elif action == "fence":
            model.program_wait_fence(program, args[0], args[1], budget)
        elif action == "fence_is":
            program.read(ctx_reg(args[0], model.CTX_FENCE), args[1])
        elif action == "class":
            ctx, name = args
            program.comment(f"context {ctx} made {name} class while its job may be saved")
            program.write(ctx_reg(ctx, model.CTX_CLASS), int(name == "deadline"))
            model.program_commit(program, ctx)
        elif action == "abort":
            ctx = args[0]
            program.comment("abort with reads in flight, then a context reset")
            program.write(ctx_reg(ctx, model.CTX_CONTROL), model.CONTROL_ENABLE | model.CONTROL_ABORT)
            program.poll(ctx_reg(ctx, model.CTX_STATUS), model.STATE_STOPPED, 3, 50_000)
            program.read(ctx_reg(ctx, model.CTX_STATUS), model.STATE_STOPPED, 0x103)
            program.read(ctx_reg(ctx, model.CTX_FAULT_CAUSE), model.FAULT_NONE, 0xF)
            program.read(ctx_reg(ctx, model.CTX_EVENT), model.EVENT_STOPPED, model.EVENT_FAULT | model.EVENT_STOPPED)
            program.write(ctx_reg(ctx, model.CTX_CONTROL), model.CONTROL_RESET)
            program.read(ctx_reg(ctx, model.CTX_STATUS), model.STATE_IDLE, 0x13)
            program.read(ctx_reg(ctx, model.CTX_FENCE), 0)
            program.write(ctx_reg(ctx, model.CTX_EVENT), 0xF)
            program.write(ctx_reg(ctx, model.CTX_CONTROL), model.CONTROL_ENABLE)
            signalled[ctx] = tails[ctx] = 0
        elif action == "block_reset":
            program.comment("block reset, then an access in the first cycle after it")
            program.block_reset(args[0])
            program.read(model.REG_ID, model.ID_VALUE)
            program.read(model.REG_STATUS, 1, 1)
            for ctx in contexts:
                program.read(ctx_reg(ctx, model.CTX_STATUS), 0)
                program.read(ctx_reg(ctx, model.CTX_FENCE), 0)
                program.read(ctx_reg(ctx, model.CTX_SAVE_BASE_LO), 0)
                program.read(ctx_reg(ctx, model.CTX_FLOW_THRESHOLD), 0)
            for key, value in case.params.get("rerun_memory", {}).items():
                program.mem_mode(key, *(value if isinstance(value, list) else [value]))
            setup_all()
            signalled = {ctx: 0 for ctx in contexts}
            tails = {ctx: 0 for ctx in contexts}
        elif action == "mem":
            key, *values = args
            program.mem_mode(key, *values)
        elif action == "perf_start":
            program.perf_start()
        elif action == "perf_stop":
            # An optional target, ["min_rate", R] or ["max_cycles", N], is checked by the testbench
            ctx, label, *target = args
            model.program_wait_fence(program, ctx, signalled[ctx], budget)
            # Block iterations of flow jobs, full-resolution pixels of pyramid jobs
            count = sum(job.block_iterations() if isinstance(job, FlowJob) else job.width * job.height
                        for job in contexts[ctx].jobs if isinstance(job, (FlowJob, PyramidJob)))
            program.perf_stop(label, count, tuple(target[0]) if target else None)
        elif action == "flow_window_start":
            program.flow_window_start(args[0])
        elif action == "flow_window_stop":
            program.flow_window_stop(args[0])
        elif action == "switch_check":
            label, percent = args
            # Each flow job of the case runs once in each of the two windows
            rows = sum(job.segments() for context in contexts.values() for job in context.jobs
                       if isinstance(job, FlowJob)) // 2
            program.switch_check(label, rows, percent)
        elif action in STEPS:
            STEPS[action](case, contexts, signalled, *args)
        else:
            raise ValueError(f"unknown step {action}")

    program.comment("completion")
    faulting = {ctx for ctx, context in contexts.items() if "fault" in context.params}
    for ctx, context in contexts.items():
        assert tails[ctx] == len(context.jobs), "every job must have run by the end"
        if ctx in faulting:
            program.poll(ctx_reg(ctx, model.CTX_STATUS), model.STATE_STOPPED, 3, budget)
        else:
            model.program_wait_fence(program, ctx, signalled[ctx], budget)
    model.program_wait_idle(program, budget)
    for ctx, context in contexts.items():
        context.add_memory(case.memory)
        if ctx in faulting:
            # A stopped job leaves its outputs partly written in a free order, so only the registers are checked
            cause = getattr(model, "FAULT_" + context.params["fault"].upper())
            program.read(ctx_reg(ctx, model.CTX_STATUS), model.STATE_STOPPED, 0x103)
            program.read(ctx_reg(ctx, model.CTX_FAULT_CAUSE), cause, 0xF)
            program.read(ctx_reg(ctx, model.CTX_FAULT_ADDR_HI), context.inputs_end >> 32, 0xFF)
            program.read(ctx_reg(ctx, model.CTX_FENCE), 0)
            program.read(ctx_reg(ctx, model.CTX_EVENT), model.EVENT_FAULT | model.EVENT_STOPPED,
                         model.EVENT_FAULT | model.EVENT_STOPPED)
        else:
            program.read(ctx_reg(ctx, model.CTX_STATUS), 0, model.STATUS_JOBS)
            program.read(ctx_reg(ctx, model.CTX_FAULT_CAUSE), model.FAULT_NONE, 0xF)
            misses = context.misses()
            program.read(ctx_reg(ctx, model.CTX_MISS_COUNT), misses)
            program.read(ctx_reg(ctx, model.CTX_EVENT), model.EVENT_MISS if misses else 0, model.EVENT_MISS)
            context.add_expected(case.expect, signalled[ctx])
        case.config_extra += context.config(model.boostable([c.deadline_class for c in contexts.values()]))
    case.max_cycles = case.params.get("max_cycles", 3 * budget)


# Steps that other case modules add, called with the case, the contexts, the fence values
# signalled so far and the step's arguments
STEPS = {}

SCENARIOS = {"flow_steps": scenario_flow_steps}
