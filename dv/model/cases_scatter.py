"""Scatter cases of the top-level testbench: surfaces, jobs, expected fields and scenarios."""

from __future__ import annotations

import dataclasses
import sys

import numpy as np

import asw_model as model
import asw_scatter_model as scatter
from asw_model import ctx_reg

FAR_DEADLINE = 1 << 40
MAX_UNITS = 2047


def generator(case):
    """The module that defines the case class, run as a script or imported."""
    return sys.modules[type(case).__module__]


# Source fields and depth


def source_field(spec: dict, rng: np.random.Generator, columns: int, rows: int, gen) -> np.ndarray:
    kind = spec.get("kind", "random")
    units = min(int(round(16 * spec.get("max_pixels", 32))), MAX_UNITS)
    flags = rng.integers(0, 256, (rows, columns))
    if kind in ("random", "smooth", "edge", "uniform"):
        words, _ = gen.make_field(dict(spec, max_pixels=units / 16), rng, columns * 8, rows * 8)
        return words
    if kind == "outward":
        # Blocks near each edge move out past it
        column_ramp = np.linspace(-units, units, columns)[None, :].repeat(rows, 0)
        row_ramp = np.linspace(-units, units, rows)[:, None].repeat(columns, 1)
        noise = rng.integers(-24, 25, (2, rows, columns))
        vx = np.clip(np.round(column_ramp) + noise[0], -units, units)
        vy = np.clip(np.round(row_ramp) + noise[1], -units, units)
        return model.pack_field(vx, vy, flags)
    if kind == "ties":
        # Magnitudes of 64 and 128 only, so that equal splats meet often
        choices = np.array([(64, 0), (-64, 0), (0, 64), (0, -64), (32, -32), (-32, 32),
                            (64, 64), (-64, -64), (128, 0), (0, -128)])
        picks = choices[rng.integers(0, len(choices), (rows, columns))]
        return model.pack_field(picks[..., 0], picks[..., 1], flags)
    if kind == "split":
        # Each row opens a gap of 1 to 8 blocks between its halves
        vx = np.zeros((rows, columns), dtype=np.int64)
        for row in range(rows):
            gap = row % 8 + 1
            left = gap // 2
            vx[row, :columns // 2] = -128 * left
            vx[row, columns // 2:] = 128 * (gap - left)
        vy = rng.integers(-48, 49, (rows, columns))
        return model.pack_field(vx, vy, flags)
    if kind == "reach":
        # Many blocks move the full 16 block rows up or down, the last splat a row can take
        vy = rng.choice([-MAX_UNITS, MAX_UNITS, 0], (rows, columns), p=[0.4, 0.4, 0.2])
        vy = vy + np.where(vy == 0, rng.integers(-400, 401, (rows, columns)), 0)
        vx = rng.integers(-300, 301, (rows, columns))
        return model.pack_field(vx, vy, flags)
    if kind == "converge":
        # Every 16x16 group of blocks lands on its centre block, so one entry takes 256 splats back to back
        by, bx = np.meshgrid(np.arange(rows), np.arange(columns), indexing="ij")
        vx = (16 * (bx // 16) + 8 - bx) * 128
        vy = (16 * (by // 16) + 8 - by) * 128
        return model.pack_field(np.clip(vx, -MAX_UNITS, MAX_UNITS), np.clip(vy, -MAX_UNITS, MAX_UNITS), flags)
    if kind == "empty_rows":
        # Most rows move down 16 blocks, one band moves 8, so whole destination rows stay empty
        vy = np.full((rows, columns), MAX_UNITS)
        first, last = spec.get("band", [4, 8])
        vy[first:last] = 1024
        vx = rng.integers(-200, 201, (rows, columns))
        return model.pack_field(vx, vy, flags)
    if kind == "held":
        # Components of -2048, which phase -256 scales to the held 2047, among slower blocks.
        # Column pairs of -2047 and -2048 meet on one entry with equal held motion, so the first stays.
        vx = rng.integers(-600, 601, (rows, columns))
        vy = rng.integers(-600, 601, (rows, columns))
        vx = np.where(rng.random((rows, columns)) < 0.2, -2048, vx)
        vy = np.where(rng.random((rows, columns)) < 0.2, -2048, vy)
        for column in spec.get("pair_columns", []):
            vx[:, column] = rng.integers(-40, 41, rows)
            vy[:, column] = rng.integers(-40, 41, rows)
            for row in range(0, rows - 2, 4):
                vx[row, column], vy[row, column] = -2047, -65
                vx[row + 2, column], vy[row + 2, column] = -2048, 65
        return model.pack_field(vx, vy, flags)
    if kind == "fill_tie":
        # The left half of each row moves 1 to 4 blocks left and the right half stays, so each gap
        # has a fast left neighbour and a slow right one
        vx = np.zeros((rows, columns), dtype=np.int64)
        for row in range(rows):
            vx[row, :columns // 2] = -128 * (row % 4 + 1) - rng.integers(0, 40)
        vy = rng.integers(-30, 31, (rows, columns))
        return model.pack_field(vx, vy, flags)
    raise ValueError(f"unknown scatter field kind {kind}")


def source_depth(spec: dict | None, rng: np.random.Generator, columns: int, rows: int) -> np.ndarray | None:
    if spec is None:
        return None
    kind = spec.get("kind", "unique")
    if kind == "unique":
        # Distinct depths, so that no fill meets two neighbours at one depth
        assert rows * columns <= 1 << 16
        return rng.permutation(1 << 16)[:rows * columns].reshape(rows, columns)
    if kind == "random":
        return rng.integers(0, 1 << 16, (rows, columns))
    if kind == "constant":
        return np.full((rows, columns), spec.get("value", 0x4000))
    if kind == "descending":
        # Each block nearer than the one before it in raster order, so every splat replaces the entry
        return (np.arange(rows * columns)[::-1] + (1 << 16) - rows * columns).reshape(rows, columns)
    if kind == "halves":
        # The left half is near and the right half far, distinct within each
        depth = rng.permutation(1 << 15)[:rows * columns].reshape(rows, columns)
        depth[:, columns // 2:] += 1 << 15
        return depth
    raise ValueError(f"unknown depth kind {kind}")


# Contexts


@dataclasses.dataclass
class ScatterRun:
    job: scatter.ScatterJob
    destination: int
    expected: np.ndarray


class ScatterContext:
    """A context with a source field, optional depth, destination fields and optionally warp work."""

    def __init__(self, params: dict, rng: np.random.Generator, gen):
        self.params = params
        self.ctx = params["ctx"]
        self.gen = gen
        self.deadline_class = params.get("class", "best_effort") == "deadline"
        self.warp = None
        if "warp" in params:
            self.warp = gen.Context(dict(params, job=params["warp"]), rng)
            self.warp_field = self.warp.field
            allocator = self.warp.allocator
            self.ring_log2 = self.warp.ring_log2
            self.ring_base = self.warp.ring_base
            self.fence_addr = self.warp.fence_addr
        else:
            allocator = gen.Allocator(gen.REGION * (self.ctx + 1))
            self.ring_log2 = params.get("ring_log2", 2)
            self.ring_base = allocator.take(max(256, (1 << self.ring_log2) * model.DESC_BYTES))
            self.fence_addr = allocator.take(256)

        # Source field and depth
        source = params["source"]
        self.columns = source["columns"]
        self.rows = source["rows"]
        pad = 256 * source.get("pitch_pad", 0)
        self.src_pitch = model.round_up(self.columns * 4, model.ALIGN) + pad
        self.depth_pitch = model.round_up(self.columns * 2, model.ALIGN) + pad
        self.field = source_field(source.get("field", {}), rng, self.columns, self.rows, gen)
        self.depth = source_depth(source.get("depth"), rng, self.columns, self.rows)
        self.src_span = scatter.field_span(self.columns, self.rows, self.src_pitch)
        self.src_base = allocator.take(self.src_span)
        self.depth_span = 0
        self.depth_base = 0
        if self.depth is not None:
            self.depth_span = scatter.field_span(self.columns, self.rows, self.depth_pitch, 2)
            self.depth_base = allocator.take(self.depth_span)

        # Destination fields, one after another inside one write window
        self.dst_pitch = self.src_pitch
        self.dst_span = scatter.field_span(self.columns, self.rows, self.dst_pitch)
        self.dst_bases = [allocator.take(self.dst_span) for _ in range(params.get("destinations", 1))]
        self.dst_expected: list[np.ndarray | None] = [None] * len(self.dst_bases)

        self.descriptors: list = []
        self.runs: list[ScatterRun] = []
        self.warp_reads_destination = False

    # Jobs

    def job(self, phase: int, destination: int = 0, depth: bool | None = None, held: int = 0,
            left_ties: int = 0, **fields) -> ScatterRun:
        depth = self.depth is not None if depth is None else depth
        assert not depth or self.depth is not None
        depth_array = self.depth if depth else None

        # A job that names held components or equal-depth fills must contain them
        assert scatter.held(self.field, phase) >= held, "too few components held at 2047"
        assert scatter.left_ties(self.field, phase, depth_array) >= left_ties, "too few equal-depth fills"
        expected = scatter.scatter(self.field, phase, depth_array)
        job = scatter.ScatterJob(
            columns=self.columns, rows=self.rows, phase=phase,
            src_base=self.src_base, src_pitch=self.src_pitch,
            dst_base=self.dst_bases[destination], dst_pitch=self.dst_pitch,
            depth_base=self.depth_base if depth else 0, depth_pitch=self.depth_pitch if depth else 0,
            depth_enable=depth, deadline=FAR_DEADLINE)
        for key, value in fields.items():
            assert hasattr(job, key), key
            setattr(job, key, value)
        run = ScatterRun(job, destination, expected)
        self.runs.append(run)
        self.descriptors.append(job)
        self.dst_expected[destination] = expected
        return run

    def warp_job(self, destination: int | None = None, **fields):
        """A warp job of the warp part; with a destination it reads that scattered field as its vectors."""
        warp = self.warp
        if destination is not None:
            assert (warp.width, warp.height) == (8 * self.columns, 8 * self.rows)
            warp.field = self.dst_expected[destination]
            warp.zero_field = False
            fields.update(field_base=self.dst_bases[destination], field_pitch=self.dst_pitch)
            self.warp_reads_destination = True
            # Warp expectations are cached by pose and rows only, and this field changes per job
            warp.expected_cache.clear()
        if self.deadline_class:
            fields.setdefault("deadline", FAR_DEADLINE)
            fields.setdefault("interval", 1 << 20)
        run = warp.job(**fields)
        self.descriptors.append(run.job)
        return run

    def fences(self) -> int:
        return sum(job.signal for job in self.descriptors)

    # Memory and windows

    def dst_region(self) -> tuple[int, int]:
        return self.dst_bases[0], self.dst_bases[-1] + self.dst_span

    def canary(self) -> np.ndarray:
        start, end = self.dst_region()
        index = np.arange((end - start) // 4, dtype=np.uint32)
        return np.uint32(self.gen.HOLE_CANARY) | np.uint32(self.ctx << 20) | (index & np.uint32(0xFFFFF))

    def windows(self) -> list[model.Window]:
        source_end = self.depth_base + self.depth_span if self.depth is not None else self.src_base + self.src_span
        start, end = self.dst_region()
        scattered = model.Window(start, end - 1, self.warp_reads_destination, True)
        if self.warp is None:
            return [model.Window(self.ring_base, self.ring_base + max(256, (1 << self.ring_log2) * 128) - 1,
                                 True, False),
                    model.Window(self.fence_addr, self.fence_addr + 255, False, True),
                    model.Window(self.src_base, source_end - 1, True, False),
                    scattered]
        warp = self.warp
        return [model.Window(self.ring_base, warp.field_base + warp.field_span - 1, True, False),
                model.Window(warp.fence_addr, warp.out_base + warp.out_span - 1, False, True),
                model.Window(self.src_base, source_end - 1, True, False),
                scattered]

    def setup(self) -> model.ContextSetup:
        quota = self.params.get("quota", [16, 8])
        bucket = self.params.get("bucket")
        return model.ContextSetup(
            ctx=self.ctx, ring_base=self.ring_base, ring_log2=self.ring_log2, fence_addr=self.fence_addr,
            windows=self.windows(), homography=self.warp.homography if self.warp else model.IDENTITY,
            deadline_class=self.deadline_class, weight=self.params.get("weight", 1),
            read_quota=quota[0], write_quota=quota[1], bucket_enable=bucket is not None,
            bucket_rate=bucket["rate"] if bucket else 0, bucket_depth=bucket["depth"] if bucket else 0)

    def config_lines(self, boostable: bool) -> list[str]:
        lines = [f"window {self.ctx} {index} {window.base:x} {window.limit:x} {window.perm()}"
                 for index, window in enumerate(self.windows())]
        quota = model.memory_quota(self.params.get("quota", [16, 8]), self.deadline_class, boostable)
        lines.append(f"quota {self.ctx} {quota[0]} {quota[1]}")
        if self.warp is not None and self.warp.runs:
            lines.append(self.warp.strip_check())
        return lines

    def add_memory(self, memory: model.MemoryImage):
        memory.add(self.ring_base, model.ring_words([job.words() for job in self.descriptors], self.ring_log2))
        memory.add(self.src_base, model.field_words(self.field, self.src_pitch))
        if self.depth is not None:
            memory.add(self.depth_base, scatter.depth_words(self.depth, self.depth_pitch))
        memory.add(self.dst_region()[0], self.canary())
        if self.warp is not None:
            warp = self.warp
            memory.add(warp.src_base, warp.src_words)
            memory.add(warp.field_base, model.field_words(self.warp_field, warp.field_pitch))
            memory.add(warp.out_base, model.linear_words(warp.initial_output(), warp.out_pitch, warp.pad_canary()))

    def add_expected(self, expect: model.MemoryImage, fence_value: int | None):
        """Destinations written by the jobs, canaries elsewhere, the warp output and the fence word."""
        words = self.canary()
        start = self.dst_region()[0]
        for base, expected in zip(self.dst_bases, self.dst_expected):
            if expected is None:
                continue
            offsets = (base - start + np.arange(self.rows)[:, None] * self.dst_pitch
                       + np.arange(self.columns)[None, :] * 4) // 4
            words[offsets] = expected
        expect.add(start, words)
        if self.warp is not None and self.warp.runs:
            self.warp.add_expected(expect, fence_value)
        elif fence_value is not None:
            expect.add(self.fence_addr, [fence_value])

    def budget(self, latency: int) -> int:
        quota = min(self.params.get("quota", [16, 8]))
        cycles = scatter.scatter_cycles(self.columns, self.rows, latency, quota) * max(1, len(self.runs))
        if self.warp is not None:
            cycles += self.warp.budget() * max(1, len(self.warp.runs))
        return cycles


# Scenarios


class ScatterScenarios:
    """Scenario bodies for the case generator; the generator's own case class takes them in."""

    def scatter_setup(self) -> list[ScatterContext]:
        gen = generator(self)
        self.scatter_list = [ScatterContext(spec, self.rng, gen) for spec in self.params["scatter_contexts"]]
        return self.scatter_list

    def scatter_by_role(self, role: str) -> ScatterContext:
        return next(c for c in self.scatter_list if c.params.get("role") == role)

    def scatter_latency(self) -> int:
        memory = self.params.get("memory", {})
        return memory.get("fixed_latency") or memory.get("latency", [20, 80])[1]

    def scatter_budget(self) -> int:
        return sum(context.budget(self.scatter_latency()) for context in self.scatter_list)

    def scatter_jobs(self, context: ScatterContext):
        """The context's jobs in ring order; a warp job with a destination reads that scattered field."""
        for spec in context.params.get("jobs", [{"phase": 128}]):
            spec = dict(spec)
            if spec.pop("warp", False):
                context.warp_job(**spec)
            else:
                context.job(**spec)

    def scatter_start(self, contexts: list[ScatterContext], tails: dict[int, int] | None = None):
        gen = generator(self)
        gen.prologue(self.program, self.variant)
        for context in contexts:
            model.program_context(self.program, context.setup())
        self.program.comment("doorbells")
        for context in contexts:
            tail = len(context.descriptors) if tails is None else tails[context.ctx]
            model.program_doorbell(self.program, context.ctx, tail)

    def scatter_finish(self, contexts: list[ScatterContext], budget: int):
        program = self.program
        program.comment("completion")
        for context in contexts:
            model.program_wait_fence(program, context.ctx, context.fences(), budget)
        model.program_wait_idle(program, budget)
        for context in contexts:
            program.read(ctx_reg(context.ctx, model.CTX_STATUS), 0, model.STATUS_JOBS)
            program.read(ctx_reg(context.ctx, model.CTX_FAULT_CAUSE), model.FAULT_NONE, 0xF)
            misses = context.params.get("misses", 0)
            program.read(ctx_reg(context.ctx, model.CTX_MISS_COUNT), misses)
            program.read(ctx_reg(context.ctx, model.CTX_EVENT), model.EVENT_MISS if misses else 0, model.EVENT_MISS)

    def scatter_close(self, contexts: list[ScatterContext]):
        for context in contexts:
            context.add_expected(self.expect, context.fences())
        self.scatter_output()

    def scatter_output(self):
        for context in self.scatter_list:
            context.add_memory(self.memory)
            self.config_extra += context.config_lines(model.boostable([c.deadline_class for c in self.scatter_list]))

    def scenario_scatter(self):
        """Every context runs its scatter jobs in ring order."""
        contexts = self.scatter_setup()
        for context in contexts:
            self.scatter_jobs(context)
        budget = self.scatter_budget()
        self.scatter_start(contexts)
        self.scatter_finish(contexts, budget)
        self.scatter_close(contexts)
        self.max_cycles = 2 * budget

    def scenario_scatter_throughput(self):
        """One full-field job timed from the doorbell to its fence, against the specification's limit."""
        context, = self.scatter_setup()
        self.scatter_jobs(context)
        budget = self.scatter_budget()
        self.scatter_start([context], {context.ctx: 0})
        program = self.program
        program.perf_start()
        model.program_doorbell(program, context.ctx, 1)
        program.comment(f"the fence must move within {self.params['limit']} cycles of the doorbell")
        model.program_wait_fence(program, context.ctx, 1, self.params["limit"])
        # A run past the limit has failed above and is waited for here, so the PERF line gives its length
        model.program_wait_fence(program, context.ctx, 1, budget)
        program.perf_stop(self.params["label"], self.params.get("pixels", context.columns * context.rows * 64),
                          ("max_cycles", self.params["limit"]))
        self.scatter_finish([context], budget)
        self.scatter_close([context])
        self.max_cycles = 2 * budget

    def scenario_scatter_compete(self):
        """Two best-effort jobs and a deadline job on the one scatter unit. The first best-effort job
        holds the unit against the second, and the deadline job displaces it; the displaced job
        restarts from row 0 later. Every destination must match the model."""
        self.scatter_setup()
        first, second, urgent = (self.scatter_by_role(role) for role in ("first", "second", "deadline"))
        for context in self.scatter_list:
            self.scatter_jobs(context)
        budget = self.scatter_budget()
        program = self.program
        self.scatter_start(self.scatter_list, {c.ctx: 0 for c in self.scatter_list})
        program.comment("the first best-effort job starts and holds the unit")
        model.program_doorbell(program, first.ctx, 1)
        program.wait(self.params.get("second_after", 1000))
        model.program_doorbell(program, second.ctx, 1)
        program.wait(self.params.get("deadline_after", 2000))
        program.comment("the deadline job displaces the running best-effort job at its next row")
        model.program_doorbell(program, urgent.ctx, 1)
        model.program_wait_fence(program, urgent.ctx, 1, budget)
        program.read(ctx_reg(first.ctx, model.CTX_FENCE), 0)
        program.read(ctx_reg(second.ctx, model.CTX_FENCE), 0)
        self.scatter_finish(self.scatter_list, budget)
        self.scatter_close(self.scatter_list)
        self.max_cycles = 2 * budget

    def scenario_scatter_abort(self):
        """ABORT of a scatter context in mid-job while another context keeps running, then a context
        reset and a clean re-run of the aborted job."""
        self.scatter_setup()
        victim = self.scatter_by_role("aborted")
        others = [c for c in self.scatter_list if c is not victim]
        for context in self.scatter_list:
            self.scatter_jobs(context)
        budget = self.scatter_budget()
        program = self.program
        self.scatter_start(self.scatter_list)
        program.wait(self.params["abort_after"])
        program.comment("abort in mid-job")
        program.write(ctx_reg(victim.ctx, model.CTX_CONTROL), model.CONTROL_ENABLE | model.CONTROL_ABORT)
        self.stopped_checks(victim, model.FAULT_NONE, None)
        program.comment("context reset and re-run")
        program.write(ctx_reg(victim.ctx, model.CTX_CONTROL), model.CONTROL_RESET)
        program.read(ctx_reg(victim.ctx, model.CTX_STATUS), model.STATE_IDLE, 0x13)
        for key, value in self.params.get("rerun_memory", {}).items():
            program.mem_mode(key, *(value if isinstance(value, list) else [value]))
        program.write(ctx_reg(victim.ctx, model.CTX_CONTROL), model.CONTROL_ENABLE)
        model.program_doorbell(program, victim.ctx, len(victim.descriptors))
        self.scatter_finish(self.scatter_list, budget)
        self.scatter_close(self.scatter_list)
        self.max_cycles = 3 * budget

    def scenario_scatter_reset(self):
        """Block reset with scatter jobs in mid-row, a register read in the first cycle after it,
        and a clean re-run."""
        self.scatter_setup()
        for context in self.scatter_list:
            self.scatter_jobs(context)
        budget = self.scatter_budget()
        program = self.program
        self.scatter_start(self.scatter_list)
        program.wait(self.params["reset_after"])
        program.comment("block reset, then an access in the first cycle after it")
        program.block_reset(self.params.get("reset_cycles", 8))
        program.read(model.REG_ID, model.ID_VALUE)
        program.read(model.REG_STATUS, 1, 1)
        for context in self.scatter_list:
            program.read(ctx_reg(context.ctx, model.CTX_STATUS), 0)
            program.read(ctx_reg(context.ctx, model.CTX_FENCE), 0)
        for key, value in self.params.get("rerun_memory", {}).items():
            program.mem_mode(key, *(value if isinstance(value, list) else [value]))
        program.comment("clean re-run")
        self.scatter_start(self.scatter_list)
        self.scatter_finish(self.scatter_list, budget)
        self.scatter_close(self.scatter_list)
        self.max_cycles = 3 * budget

    def scenario_scatter_commit(self):
        """A warp strip of one context is running when software commits a new homography and the
        same context's scatter job starts its first row, which loads the commit. The strip keeps
        the homography it latched at its start, and the later strips take the new one."""
        gen = generator(self)
        context, = self.scatter_setup()
        warp = context.warp
        second = gen.make_pose(self.params["second_pose"], self.rng, warp.width, warp.height)
        settle = self.params.get("settle", 1500)
        load_within = self.params.get("load_within", 2500)
        # The strip takes at least width x rows / 4 cycles at the peak rate
        assert settle + load_within + 200 < warp.width * warp.strip_rows // 4
        run = context.warp_job()
        run.expected = model.warp_frame(warp.texels, warp.fmt, None if warp.zero_field else warp.field, None,
                                        warp.strip_rows, [warp.homography] + [second] * (run.job.strips - 1))
        self.scatter_jobs(context)
        budget = self.scatter_budget()
        program = self.program

        self.scatter_start([context], {context.ctx: 1})
        program.wait(settle)
        program.comment("new homography committed while strip 0 runs")
        model.program_homography(program, context.ctx, second)
        model.program_commit(program, context.ctx)
        program.comment("the scatter job's first row loads the commit")
        model.program_doorbell(program, context.ctx, 2)
        program.poll(ctx_reg(context.ctx, model.CTX_STATUS), 0, model.STATUS_COMMIT_PENDING, load_within)
        self.scatter_finish([context], budget)
        self.scatter_close([context])
        self.max_cycles = 2 * budget

    def scenario_scatter_order(self):
        """Doorbells at set times, then one context's jobs must finish while the others' have not."""
        self.scatter_setup()
        for context in self.scatter_list:
            self.scatter_jobs(context)
        budget = self.scatter_budget()
        program = self.program
        self.scatter_start(self.scatter_list, {c.ctx: 0 for c in self.scatter_list})
        for ctx, wait in self.params["doorbells"]:
            context = next(c for c in self.scatter_list if c.ctx == ctx)
            model.program_doorbell(program, ctx, len(context.descriptors))
            program.wait(wait)
        first = next(c for c in self.scatter_list if c.ctx == self.params["first"])
        program.comment(f"context {first.ctx} finishes first")
        model.program_wait_fence(program, first.ctx, first.fences(), budget)
        for context in self.scatter_list:
            if context is not first:
                program.read(ctx_reg(context.ctx, model.CTX_FENCE), 0)
        self.scatter_finish(self.scatter_list, budget)
        self.scatter_close(self.scatter_list)
        self.max_cycles = 2 * budget

    def scenario_scatter_error(self):
        """An error response on one source row faults its context only; the job behind it on the
        unit then runs and completes."""
        self.scatter_setup()
        spec = self.params["error"]
        victim = next(c for c in self.scatter_list if c.ctx == spec["ctx"])
        others = [c for c in self.scatter_list if c is not victim]
        for context in self.scatter_list:
            self.scatter_jobs(context)
        row = victim.src_base + spec["row"] * victim.src_pitch
        self.config_extra.append(f"error_region {row:x} {row + victim.src_pitch - 1:x} rd")
        budget = self.scatter_budget()
        self.scatter_start(self.scatter_list)
        self.program.comment(f"read error on source row {spec['row']} of context {victim.ctx}")
        self.stopped_checks(victim, model.FAULT_RESP_RD, row)
        self.scatter_finish(others, budget)
        self.scatter_close(others)
        self.expect.add(victim.fence_addr, [0])
        self.max_cycles = 2 * budget

    def scenario_scatter_displace(self):
        """A best-effort job whose bucket lets it move only while boosted holds the unit when a
        deadline job arrives. The deadline job must finish within the given limit, and the
        best-effort job's bucket is then committed off, so it restarts and completes."""
        self.scatter_setup()
        slow = self.scatter_by_role("slow")
        urgent = self.scatter_by_role("deadline")
        for context in self.scatter_list:
            self.scatter_jobs(context)
        budget = self.scatter_budget() + self.params.get("stall", 0)
        program = self.program
        self.scatter_start(self.scatter_list, {c.ctx: 0 for c in self.scatter_list})
        model.program_doorbell(program, slow.ctx, 1)
        program.wait(self.params.get("settle", 3000))
        program.comment(f"the deadline job must be done within {self.params['limit']} cycles")
        model.program_doorbell(program, urgent.ctx, 1)
        model.program_wait_fence(program, urgent.ctx, 1, self.params["limit"])
        program.read(ctx_reg(slow.ctx, model.CTX_FENCE), 0)
        program.comment("bucket off for the best-effort context, loaded when it starts again")
        model.program_wait_fence(program, urgent.ctx, 1, budget)
        program.write(ctx_reg(slow.ctx, model.CTX_CLASS), 0)
        model.program_commit(program, slow.ctx)
        self.scatter_finish(self.scatter_list, budget)
        self.scatter_close(self.scatter_list)
        self.max_cycles = 2 * budget
