#!/usr/bin/env python3
"""Writes a top-level test case directory from its parameter file in dv/tests/cases."""

from __future__ import annotations

import argparse
import dataclasses
import json
import sys
from pathlib import Path

import numpy as np

import asw_model as model
from asw_model import ctx_reg

CASE_DIR = Path(__file__).resolve().parents[1] / "tests" / "cases"

REGION = 0x0400_0000
HIGH_REGION = 0x80_0000_0000
GUARD = 0x1000
FAR_DEADLINE = 1 << 40
FAR_INTERVAL = 1 << 20
PAD_CANARY = 0x5A00_0000
HOLE_CANARY = 0xA500_0000


class Allocator:
    def __init__(self, base: int):
        self.next = base

    def take(self, size: int) -> int:
        base = model.round_up(self.next, GUARD)
        self.next = base + size + GUARD
        return base


# Fields and poses


def make_field(spec: dict, rng: np.random.Generator, width: int, height: int):
    """Field words (rows x columns) and whether the job uses a zero field."""
    rows, columns = -(-height // 8), -(-width // 8)
    kind = spec.get("kind", "zero")
    units = int(round(16 * spec.get("max_pixels", 32)))
    flags = rng.integers(0, 256, (rows, columns))
    if kind == "zero":
        # Junk vectors that a zero-field job must not use
        return model.pack_field(rng.integers(-units, units + 1, (rows, columns)),
                                rng.integers(-units, units + 1, (rows, columns)), flags), True
    if kind == "uniform":
        vx, vy = (int(round(16 * v)) for v in spec["vector"])
        return model.pack_field(np.full((rows, columns), vx), np.full((rows, columns), vy), flags), False
    if kind == "random":
        return model.pack_field(rng.integers(-units, units + 1, (rows, columns)),
                                rng.integers(-units, units + 1, (rows, columns)), flags), False
    if kind == "smooth":
        parts = []
        for _ in range(2):
            coarse = rng.uniform(-units, units, (4, 4))
            row_index = np.linspace(0, 3, rows)
            column_index = np.linspace(0, 3, columns)
            across = np.array([np.interp(column_index, np.arange(4), line) for line in coarse])
            fine = np.array([np.interp(row_index, np.arange(4), line) for line in across.T]).T
            noise = rng.integers(-16, 17, (rows, columns))
            parts.append(np.clip(np.round(fine) + noise, -units, units).astype(np.int64))
        return model.pack_field(parts[0], parts[1], flags), False
    if kind == "edge":
        # Outward vectors that push samples past every frame edge
        column_ramp = np.linspace(units, -units, columns)[None, :].repeat(rows, 0)
        row_ramp = np.linspace(units, -units, rows)[:, None].repeat(columns, 1)
        noise = rng.integers(-8, 9, (2, rows, columns))
        vx = np.clip(np.round(column_ramp) + noise[0], -units, units)
        vy = np.clip(np.round(row_ramp) + noise[1], -units, units)
        return model.pack_field(vx, vy, flags), False
    raise ValueError(f"unknown field kind {kind}")


def make_pose(spec: dict, rng: np.random.Generator, width: int, height: int) -> tuple:
    kind = spec.get("kind", "identity")
    if kind == "identity":
        return model.IDENTITY
    if kind == "translation":
        return model.quantize_homography(model.pose_matrix(width, height, shift=spec["pixels"]))
    if kind == "rotation":
        return model.quantize_homography(model.pose_matrix(
            width, height, degrees=spec["degrees"], shift=spec.get("shift", (0.0, 0.0))))
    if kind == "random":
        size = max(width, height)
        limit = spec.get("max_degrees", 5.0)
        shift = spec.get("max_shift", 16.0)
        perspective = spec.get("perspective", 0.03)
        scale = spec.get("scale", 0.05)
        return model.quantize_homography(model.pose_matrix(
            width, height,
            degrees=rng.uniform(-limit, limit),
            shift=tuple(rng.uniform(-shift, shift, 2)),
            perspective=tuple(rng.uniform(-perspective, perspective, 2) / size),
            scale=rng.uniform(1 - scale, 1 + scale)))
    raise ValueError(f"unknown pose kind {kind}")


# Contexts and jobs


@dataclasses.dataclass
class JobRun:
    job: model.WarpJob
    homography: tuple
    expected: np.ndarray
    first_row: int
    writes_output: bool = True


class Context:
    def __init__(self, params: dict, rng: np.random.Generator):
        self.params = params
        self.ctx = params["ctx"]
        job = params["job"]
        self.width = job["width"]
        self.height = job["height"]
        self.fmt = model.FORMAT_NAMES[job.get("format", "rgba8")]
        self.strip_rows = job.get("strip_rows", 16)
        self.deadline_class = params.get("class", "best_effort") == "deadline"
        self.deadline = params.get("deadline", "far")
        self.irq = params.get("irq", False)

        # Layout
        base = HIGH_REGION if params.get("high_address") else 0
        self.region = base + REGION * (self.ctx + 1)
        allocator = Allocator(self.region)
        self.ring_log2 = params.get("ring_log2", 2)
        self.exact_windows = params.get("windows") == "exact"
        ring_bytes = max(256, (1 << self.ring_log2) * model.DESC_BYTES)
        self.ring_base = allocator.take(ring_bytes + (256 if self.exact_windows else 0))
        self.src_pitch = model.tiled_pitch(self.width)
        self.src_base = allocator.take(-(-self.height // 8) * self.src_pitch)
        self.field_pitch = model.field_pitch(self.width)
        self.field_rows = -(-self.height // 8)
        self.field_span = (self.field_rows - 1) * self.field_pitch + model.round_up(-(-self.width // 8) * 4, 256)
        self.field_base = allocator.take(self.field_span)
        self.out_pitch = model.linear_pitch(self.width)
        self.out_span = model.linear_span(self.width, self.height, self.out_pitch)
        if self.exact_windows:
            # The fence word shares the ring's window, so the output window holds the output only
            self.fence_addr = self.ring_base + ring_bytes
            self.out_base = allocator.take(self.out_span)
        else:
            self.fence_addr = allocator.take(256 + self.out_span)
            self.out_base = self.fence_addr + 256
        self.allocator = allocator

        # Content
        self.texels = rng.integers(0, 1 << 32, (self.height, self.width), dtype=np.uint64).astype(np.uint32)
        self.src_words = model.tiled_words(self.texels, self.src_pitch, rng)
        self.field, self.zero_field = make_field(job.get("field", {}), rng, self.width, self.height)
        self.homography = make_pose(job.get("pose", {}), rng, self.width, self.height)
        self.windows = self.default_windows()
        self.runs: list[JobRun] = []
        self.event_enable = model.EVENT_FENCE if self.irq else 0
        self.hole: int | None = None
        self.untouched = False
        self.malform = params.get("malform")
        self.expected_cache: dict[tuple, np.ndarray] = {}

    def default_windows(self) -> list[model.Window]:
        if self.exact_windows:
            return [
                model.Window(self.ring_base, self.fence_addr + 255, True, True),
                model.Window(self.src_base, self.src_base + len(self.src_words) * 4 - 1, True, False),
                model.Window(self.field_base, self.field_base + self.field_span - 1, True, False),
                model.Window(self.out_base, self.out_base + self.out_span - 1, False, True),
            ]
        return [
            model.Window(self.ring_base, self.ring_base + max(256, (1 << self.ring_log2) * 128) - 1, True, False),
            model.Window(self.src_base, self.src_base + len(self.src_words) * 4 - 1, True, False),
            model.Window(self.field_base, self.field_base + self.field_span - 1, True, False),
            model.Window(self.fence_addr, self.out_base + self.out_span - 1, False, True),
        ]

    def job(self, homography=None, first_row: int = 0, rows: int | None = None, deadline: int | None = None,
            interval: int | None = None, **fields) -> JobRun:
        """A warp job over output rows [first_row, first_row + rows) of this context's surfaces.

        fields overrides descriptor fields (wait, wait_value, signal, irq, strip_rows); a job whose
        out_base is overridden writes elsewhere and adds nothing to the expected output."""
        rows = self.height - first_row if rows is None else rows
        assert first_row % 8 == 0
        homography = self.homography if homography is None else homography
        texels = self.texels[first_row:first_row + rows]
        field = self.field[first_row // 8:-(-(first_row + rows) // 8)]
        if deadline is None:
            deadline = FAR_DEADLINE if self.deadline == "far" else 0
        if interval is None:
            interval = FAR_INTERVAL if self.deadline == "far" else 0
        job = model.WarpJob(
            width=self.width, height=rows, fmt=self.fmt, strip_rows=self.strip_rows,
            src_base=self.src_base + first_row // 8 * self.src_pitch, src_pitch=self.src_pitch,
            field_base=self.field_base + first_row // 8 * self.field_pitch, field_pitch=self.field_pitch,
            out_base=self.out_base + first_row * self.out_pitch, out_pitch=self.out_pitch,
            zero_field=self.zero_field, irq=self.irq,
            deadline=deadline & model.TIME_MASK, strip_interval=interval)
        for key, value in fields.items():
            assert hasattr(job, key), key
            setattr(job, key, value)
        if self.malform is not None:
            for key, value in self.malform.get("set", {}).items():
                setattr(job, key, value)
            for key, delta in self.malform.get("add", {}).items():
                setattr(job, key, getattr(job, key) + delta)
        if self.malform is None or self.malform.get("cause") is None:
            key = (tuple(homography), first_row, rows)
            if key not in self.expected_cache:
                self.expected_cache[key] = model.warp_frame(
                    texels, self.fmt, None if self.zero_field else field, homography, self.strip_rows)
            expected = self.expected_cache[key]
        else:
            expected = np.zeros((rows, self.width), dtype=np.uint32)
        run = JobRun(job, homography, expected, first_row, "out_base" not in fields)
        self.runs.append(run)
        return run

    def setup(self) -> model.ContextSetup:
        quota = self.params.get("quota", [16, 8])
        bucket = self.params.get("bucket")
        return model.ContextSetup(
            ctx=self.ctx, ring_base=self.ring_base, ring_log2=self.ring_log2, fence_addr=self.fence_addr,
            windows=self.windows, homography=self.homography, deadline_class=self.deadline_class,
            weight=self.params.get("weight", 1), read_quota=quota[0], write_quota=quota[1],
            bucket_enable=bucket is not None, bucket_rate=bucket["rate"] if bucket else 0,
            bucket_depth=bucket["depth"] if bucket else 0, event_enable=self.event_enable)

    def output(self) -> np.ndarray:
        out = self.initial_output()
        for run in self.runs:
            if run.writes_output:
                out[run.first_row:run.first_row + run.expected.shape[0]] = run.expected
        return out

    def initial_output(self) -> np.ndarray:
        if not self.untouched:
            return np.zeros((self.height, self.width), dtype=np.uint32)
        # A canary in every pixel of an output that must stay unwritten
        index = np.arange(self.height * self.width, dtype=np.uint32).reshape(self.height, self.width)
        return np.uint32(HOLE_CANARY) | (np.uint32(self.ctx) << 20) | (index & 0xFFFFF)

    def add_memory(self, memory: model.MemoryImage):
        memory.add(self.ring_base, model.ring_words([run.job.words() for run in self.runs], self.ring_log2))
        memory.add(self.src_base, self.src_words)
        memory.add(self.field_base, model.field_words(self.field, self.field_pitch))
        out = model.linear_words(self.initial_output(), self.out_pitch, self.pad_canary())
        if self.hole is not None:
            start = (self.hole - self.out_base) // 4
            out[start:start + 64] = self.hole_canary()
        memory.add(self.out_base, out)

    def hole_canary(self) -> np.ndarray:
        return np.arange(64, dtype=np.uint32) | np.uint32(HOLE_CANARY)

    def pad_canary(self) -> np.ndarray:
        words = self.out_pitch // 4
        index = np.arange(self.height * words, dtype=np.uint32).reshape(self.height, words)
        return PAD_CANARY | (self.ctx << 20) | (index & 0xFFFFF)

    def add_expected(self, expect: model.MemoryImage, fence_value: int | None):
        """Expected output and fence word; fence_value None leaves the fence word unchecked."""
        expect.add(self.out_base, model.linear_words(self.output(), self.out_pitch, self.pad_canary()))
        if fence_value is not None:
            expect.add(self.fence_addr, [fence_value])

    def strip_check(self) -> str:
        return (f"strip_check {self.ctx} {self.out_base:x} {self.out_pitch:x} {self.width:x} "
                f"{self.height:x} {self.strip_rows:x}")

    def budget(self) -> int:
        return model.warp_cycles(self.width, self.height)


# Program pieces


def prologue(program: model.Program, variant: str, irq_mask: int = 0):
    program.comment("identification and global enable")
    program.read(model.REG_ID, model.ID_VALUE)
    program.read(model.REG_CONFIG, (8 << 8) | (variant == "mv"), 0xF01)
    program.write(model.REG_IRQ_ENABLE, irq_mask)
    program.write(model.REG_CONTROL, 1)


def start(program: model.Program, contexts: list[Context], tails: dict[int, int] | None = None):
    for context in contexts:
        model.program_context(program, context.setup())
    program.comment("doorbells")
    for context in contexts:
        tail = len(context.runs) if tails is None else tails[context.ctx]
        model.program_doorbell(program, context.ctx, tail)


def finish(program: model.Program, contexts: list[Context], fences: dict[int, int], budget: int):
    program.comment("completion")
    for context in contexts:
        if context.irq:
            program.wait_irq(budget)
            program.read(ctx_reg(context.ctx, model.CTX_EVENT), model.EVENT_FENCE, model.EVENT_FENCE)
            program.write(ctx_reg(context.ctx, model.CTX_EVENT), model.EVENT_FENCE)
            program.read(model.REG_IRQ_STATUS, 0, 1 << context.ctx)
        model.program_wait_fence(program, context.ctx, fences[context.ctx], budget)
    model.program_wait_idle(program, budget)
    for context in contexts:
        program.read(ctx_reg(context.ctx, model.CTX_STATUS), 0, model.STATUS_JOBS)
        program.read(ctx_reg(context.ctx, model.CTX_FAULT_CAUSE), model.FAULT_NONE, 0xF)
        if context.deadline_class:
            strips = sum(run.job.strips for run in context.runs)
            misses = 0 if context.deadline == "far" else strips
            program.read(ctx_reg(context.ctx, model.CTX_MISS_COUNT), misses)
            program.read(ctx_reg(context.ctx, model.CTX_EVENT), model.EVENT_MISS if misses else 0,
                         model.EVENT_MISS)


# Scenarios


class Case:
    def __init__(self, name: str, params: dict):
        self.name = name
        self.params = params
        self.rng = np.random.default_rng(params["seed"])
        self.variant = params.get("variant", "flow")
        self.contexts = [Context(spec, self.rng) for spec in params.get("contexts", [])]
        self.program = model.Program()
        self.memory = model.MemoryImage()
        self.expect = model.MemoryImage()
        self.config_extra: list[str] = []
        self.strip_checked: set[int] = set()
        self.max_cycles = 0

    def context(self, ctx: int) -> Context:
        return next(context for context in self.contexts if context.ctx == ctx)

    def irq_mask(self) -> int:
        return sum(1 << context.ctx for context in self.contexts if context.event_enable)

    def budget(self) -> int:
        return sum(context.budget() for context in self.contexts)

    # Scenario bodies

    def scenario_run(self):
        """Every context runs its job once."""
        for context in self.contexts:
            context.job()
        prologue(self.program, self.variant, self.irq_mask())
        start(self.program, self.contexts)
        finish(self.program, self.contexts, {c.ctx: 1 for c in self.contexts}, self.budget())
        for context in self.contexts:
            context.add_expected(self.expect, 1)
            self.strip_checked.add(context.ctx)
        self.max_cycles = 2 * self.budget()

    def scenario_throughput(self):
        context = self.contexts[0]
        context.job()
        prologue(self.program, self.variant)
        model.program_context(self.program, context.setup())
        self.program.perf_start()
        model.program_doorbell(self.program, context.ctx, 1)
        model.program_wait_fence(self.program, context.ctx, 1, context.budget())
        self.program.perf_stop(self.params.get("label", self.name), context.width * context.height)
        model.program_wait_idle(self.program, context.budget())
        context.add_expected(self.expect, 1)
        self.strip_checked.add(context.ctx)
        self.max_cycles = 2 * context.budget()

    def scenario_commit(self):
        """Top half with the first pose, a shadow update without COMMIT during it,
        then COMMIT and the bottom half, which must use the second pose."""
        context = self.contexts[0]
        half = context.height // 2
        assert half % context.strip_rows == 0
        second = make_pose(self.params["second_pose"], self.rng, context.width, half)
        context.job(first_row=0, rows=half)
        context.job(homography=second, first_row=half, rows=half)
        registers = [ctx_reg(context.ctx, model.CTX_HOMOGRAPHY + 4 * index) for index in range(9)]
        budget = context.budget()

        prologue(self.program, self.variant)
        start(self.program, [context], {context.ctx: 1})
        self.program.comment("shadow update in mid-job, no COMMIT")
        self.program.wait(self.params.get("update_after", 200))
        model.program_homography(self.program, context.ctx, second)
        model.program_wait_fence(self.program, context.ctx, 1, budget)
        self.program.read(ctx_reg(context.ctx, model.CTX_STATUS), 0, model.STATUS_COMMIT_PENDING)
        for address, coefficient in zip(registers, second):
            self.program.read(address, coefficient)

        self.program.comment("COMMIT, taken at the next strip start")
        model.program_commit(self.program, context.ctx)
        self.program.read(ctx_reg(context.ctx, model.CTX_STATUS), model.STATUS_COMMIT_PENDING,
                          model.STATUS_COMMIT_PENDING)
        model.program_doorbell(self.program, context.ctx, 2)
        finish(self.program, [context], {context.ctx: 2}, budget)
        self.program.read(ctx_reg(context.ctx, model.CTX_STATUS), 0, model.STATUS_COMMIT_PENDING)
        context.add_expected(self.expect, 2)
        self.strip_checked.add(context.ctx)
        self.max_cycles = 3 * budget

    def stopped_checks(self, context: Context, cause: int, address: int | None):
        ctx = context.ctx
        self.program.poll(ctx_reg(ctx, model.CTX_STATUS), model.STATE_STOPPED, 3, 20_000)
        self.program.read(ctx_reg(ctx, model.CTX_FAULT_CAUSE), cause, 0xF)
        if address is not None:
            self.program.read(ctx_reg(ctx, model.CTX_FAULT_ADDR_LO), address & 0xFFFF_FFFF, 0xFFFF_FF00)
            self.program.read(ctx_reg(ctx, model.CTX_FAULT_ADDR_HI), address >> 32, 0xFF)
        events = model.EVENT_STOPPED | (model.EVENT_FAULT if cause else 0)
        self.program.read(ctx_reg(ctx, model.CTX_EVENT), events, model.EVENT_FENCE | model.EVENT_FAULT
                          | model.EVENT_STOPPED)
        self.program.read(ctx_reg(ctx, model.CTX_FENCE), 0)

    def faulting_run(self, victim: Context, cause: int, address: int):
        """The victim faults while the other contexts complete; only firm words of the victim are expected."""
        for context in self.contexts:
            context.job()
        victim.event_enable = model.EVENT_FAULT
        others = [context for context in self.contexts if context is not victim]
        prologue(self.program, self.variant, 1 << victim.ctx)
        start(self.program, self.contexts)
        self.program.comment("fault of the victim context")
        self.program.wait_irq(victim.budget())
        self.program.read(model.REG_IRQ_STATUS, 1 << victim.ctx, 0xFF)
        self.stopped_checks(victim, cause, address)
        self.program.write(ctx_reg(victim.ctx, model.CTX_EVENT), 0xF)
        self.program.read(model.REG_IRQ_STATUS, 0, 0xFF)
        finish(self.program, others, {c.ctx: 1 for c in others}, self.budget())
        for context in others:
            context.add_expected(self.expect, 1)
            self.strip_checked.add(context.ctx)
        self.expect.add(victim.fence_addr, [0])
        self.max_cycles = 2 * self.budget()

    def scenario_window_fault(self):
        spec = self.params["fault"]
        victim = self.context(spec["ctx"])
        row = spec["strip"] * victim.strip_rows + spec["row"]
        hole = victim.out_base + row * victim.out_pitch + spec["block"] * 256
        assert spec["row"] < victim.strip_rows and (spec["block"] + 1) * 64 <= victim.width
        victim.windows = [
            model.Window(victim.ring_base, victim.field_base + victim.field_span - 1, True, False),
            model.Window(victim.fence_addr, hole - 1, False, True),
            model.Window(hole + 256, victim.out_base + victim.out_span - 1, False, True),
        ]
        victim.hole = hole
        self.faulting_run(victim, model.FAULT_WINDOW_WR, hole)
        self.expect.add(hole, victim.hole_canary())

    def scenario_error_response(self):
        spec = self.params["error"]
        victim = self.context(spec["ctx"])
        tile_x, tile_y = spec["tile"]
        tile = victim.src_base + tile_y * victim.src_pitch + tile_x * 256
        self.config_extra.append(f"error_region {tile:x} {tile + 255:x} rd")
        self.faulting_run(victim, model.FAULT_RESP_RD, tile)

    def scenario_abort(self):
        """ABORT while the tile fills are in flight, then a context reset and a clean re-run."""
        context = self.contexts[0]
        context.job()
        ctx = context.ctx
        prologue(self.program, self.variant)
        start(self.program, [context])
        self.program.comment("abort with the reads in flight")
        self.program.wait(self.params["abort_after"])
        self.program.write(ctx_reg(ctx, model.CTX_CONTROL), model.CONTROL_ENABLE | model.CONTROL_ABORT)
        self.stopped_checks(context, model.FAULT_NONE, None)
        self.rerun(context)
        self.max_cycles = 3 * context.budget()

    def rerun(self, context: Context, homography=None):
        ctx = context.ctx
        self.program.comment("context reset and re-run")
        if homography is not None:
            model.program_homography(self.program, ctx, homography)
        self.program.write(ctx_reg(ctx, model.CTX_CONTROL), model.CONTROL_RESET)
        self.program.read(ctx_reg(ctx, model.CTX_STATUS), model.STATE_IDLE, 0x13)
        for offset in (model.CTX_RING_HEAD, model.CTX_RING_TAIL, model.CTX_FENCE, model.CTX_EVENT,
                       model.CTX_FAULT_CAUSE, model.CTX_MISS_COUNT, model.CTX_CONTROL):
            self.program.read(ctx_reg(ctx, offset), 0)
        self.program.read(ctx_reg(ctx, model.CTX_RING_BASE_LO), context.ring_base & 0xFFFF_FF00)
        for key, value in self.params.get("rerun_memory", {}).items():
            self.program.mem_mode(key, *(value if isinstance(value, list) else [value]))
        self.program.write(ctx_reg(ctx, model.CTX_CONTROL), model.CONTROL_ENABLE)
        model.program_doorbell(self.program, ctx, 1)
        finish(self.program, [context], {ctx: 1}, self.budget())
        if homography is not None:
            context.runs = [JobRun(context.runs[0].job, homography,
                                   model.warp_frame(context.texels, context.fmt,
                                                    None if context.zero_field else context.field,
                                                    homography, context.strip_rows), 0)]
        context.add_expected(self.expect, 1)

    def scenario_context_reset(self):
        """A finished context is disabled, reset and re-run with a new pose that the reset loads,
        while another context keeps running."""
        for context in self.contexts:
            context.job()
        target = self.contexts[0]
        others = self.contexts[1:]
        ctx = target.ctx
        second = make_pose(self.params["second_pose"], self.rng, target.width, target.height)
        prologue(self.program, self.variant)
        start(self.program, self.contexts)
        model.program_wait_fence(self.program, ctx, 1, target.budget())
        self.program.write(ctx_reg(ctx, model.CTX_CONTROL), 0)
        self.program.poll(ctx_reg(ctx, model.CTX_STATUS), model.STATE_IDLE, model.STATUS_JOBS | 3, 20_000)
        self.program.read(ctx_reg(ctx, model.CTX_EVENT), 0, model.EVENT_FAULT | model.EVENT_STOPPED)
        self.program.frame(ctx)
        self.rerun(target, second)
        finish(self.program, others, {c.ctx: 1 for c in others}, self.budget())
        for context in others:
            context.add_expected(self.expect, 1)
        self.strip_checked.update(context.ctx for context in self.contexts)
        self.max_cycles = 3 * self.budget()

    def scenario_block_reset(self):
        """Block reset in mid-traffic, an access in the first cycle after it, and a clean re-run."""
        for context in self.contexts:
            context.job()
        prologue(self.program, self.variant)
        start(self.program, self.contexts)
        self.program.wait(self.params["reset_after"])
        self.program.comment("block reset, then an access in the first cycle after it")
        self.program.block_reset(self.params.get("reset_cycles", 8))
        self.program.read(model.REG_ID, model.ID_VALUE)
        self.program.read(model.REG_STATUS, 1, 1)
        self.program.read(model.REG_CONTROL, 0)
        self.program.read(model.REG_IRQ_STATUS, 0)
        for context in self.contexts:
            ctx = context.ctx
            for offset, value in ((model.CTX_STATUS, 0), (model.CTX_RING_HEAD, 0), (model.CTX_RING_BASE_LO, 0),
                                  (model.CTX_FENCE, 0), (model.CTX_CLASS, 0), (model.CTX_QUOTA, 0x0008_0010),
                                  (model.CTX_WINDOW + 4, 0)):
                self.program.read(ctx_reg(ctx, offset), value)
            for index, coefficient in enumerate(model.IDENTITY):
                self.program.read(ctx_reg(ctx, model.CTX_HOMOGRAPHY + 4 * index), coefficient)
        for key, value in self.params.get("rerun_memory", {}).items():
            self.program.mem_mode(key, *(value if isinstance(value, list) else [value]))
        self.program.comment("clean re-run")
        prologue(self.program, self.variant)
        start(self.program, self.contexts)
        finish(self.program, self.contexts, {c.ctx: 1 for c in self.contexts}, self.budget())
        for context in self.contexts:
            context.add_expected(self.expect, 1)
            self.strip_checked.add(context.ctx)
        self.max_cycles = 3 * self.budget()

    def scenario_descriptor_faults(self):
        """Malformed first descriptors fault their contexts at decode and write nothing;
        the other contexts complete."""
        for context in self.contexts:
            context.job()
        victims = [c for c in self.contexts if c.malform is not None and c.malform.get("cause") is not None]
        others = [c for c in self.contexts if c not in victims]
        prologue(self.program, self.variant)
        start(self.program, self.contexts)
        self.program.comment("decode faults")
        for victim in victims:
            cause = getattr(model, "FAULT_" + victim.malform["cause"])
            self.program.poll(ctx_reg(victim.ctx, model.CTX_STATUS), model.STATE_STOPPED, 3, 20_000)
            self.program.read(ctx_reg(victim.ctx, model.CTX_FAULT_CAUSE), cause, 0xF)
            self.program.read(ctx_reg(victim.ctx, model.CTX_FAULT_ADDR_LO), victim.ring_base & 0xFFFF_FFFF)
            self.program.read(ctx_reg(victim.ctx, model.CTX_FAULT_ADDR_HI), victim.ring_base >> 32, 0xFF)
            self.program.read(ctx_reg(victim.ctx, model.CTX_RING_HEAD), 0)
            self.program.read(ctx_reg(victim.ctx, model.CTX_FENCE), 0)
            self.program.read(ctx_reg(victim.ctx, model.CTX_EVENT), model.EVENT_FAULT | model.EVENT_STOPPED,
                              model.EVENT_FENCE | model.EVENT_FAULT | model.EVENT_STOPPED)
            victim.add_expected(self.expect, 0)
        finish(self.program, others, {c.ctx: 1 for c in others}, self.budget())
        for context in others:
            context.add_expected(self.expect, 1)
            self.strip_checked.add(context.ctx)
        self.max_cycles = 2 * self.budget()

    def scenario_registers(self):
        """Reset values, field masks, strobes and error responses of the register block."""
        program = self.program
        ctx = self.params.get("ctx", 0)
        base = ctx_reg(ctx, 0)
        program.comment("global reset values")
        for address, value in ((model.REG_ID, model.ID_VALUE), (model.REG_CONTROL, 0), (model.REG_STATUS, 1),
                               (model.REG_IRQ_STATUS, 0), (model.REG_IRQ_ENABLE, 0),
                               (model.REG_BE_CAP, 0x000C_0018), (model.REG_DRR_QUANTUM, 0x0000_1000),
                               (model.REG_STREAM_WATCHDOG, 0)):
            program.read(address, value)
        program.read(model.REG_CONFIG, (8 << 8) | (self.variant == "mv"), 0xF01)

        program.comment("context reset values")
        resets = {model.CTX_RING_SIZE: 1, model.CTX_WEIGHT: 1, model.CTX_QUOTA: 0x0008_0010}
        for offset in range(0, 0xC4, 4):
            value = resets.get(offset, 0)
            if model.CTX_HOMOGRAPHY <= offset:
                value = model.IDENTITY[(offset - model.CTX_HOMOGRAPHY) // 4]
            if model.CTX_WINDOW <= offset < model.CTX_HOMOGRAPHY and offset % 16 == 8:
                value = 0xFF
            program.read(base + offset, value)

        program.comment("read-only and unmapped addresses")
        for address in (model.REG_ID, model.REG_CONFIG, model.REG_STATUS, base + model.CTX_RING_HEAD,
                        base + model.CTX_STATUS, base + model.CTX_FENCE, base + model.CTX_FAULT_CAUSE,
                        base + model.CTX_MISS_COUNT):
            program.write_err(address, 0xFFFF_FFFF)
        program.read(model.REG_ID, model.ID_VALUE)
        for address in (0x024, 0x0FC, base + 0xC4, base + 0xFC, 0x900, 0xFFFC):
            program.read_err(address)
            program.write_err(address, 0)

        program.comment("field masks")
        for address, value, readback in (
                (base + model.CTX_RING_BASE_LO, 0xFFFF_FFFF, 0xFFFF_FF00),
                (base + model.CTX_RING_BASE_HI, 0xFFFF_FFFF, 0xFF),
                (base + model.CTX_FENCE_ADDR_LO, 0xFFFF_FFFF, 0xFFFF_FFFC),
                (base + model.CTX_EVENT_ENABLE, 0xFFFF_FFFF, 0xF),
                (base + model.CTX_CLASS, 0xFFFF_FFFF, 0x3),
                (base + model.CTX_WEIGHT, 0xFFFF_FFFF, 0xFF),
                (base + model.CTX_BUCKET_RATE, 0xFFFF_FFFF, 0xFFFF),
                (base + model.CTX_BUCKET_DEPTH, 0xFFFF_FFFF, 0xFF_FFFF),
                (base + model.CTX_WINDOW + 0x4, 0xFFFF_FFFF, 0x3_00FF),
                (base + model.CTX_WINDOW + 0x8, 0x1234_56AB, 0x1234_56FF),
                (base + model.CTX_HOMOGRAPHY + 0x20, 0x8765_4321, 0x8765_4321),
                (model.REG_IRQ_ENABLE, 0xFFFF_FFFF, 0x3FF),
                (model.REG_STREAM_WATCHDOG, 0xDEAD_BEEF, 0xDEAD_BEEF),
                (model.REG_BE_CAP, 0x0010_0020, 0x0010_0020)):
            program.write(address, value)
            program.read(address, readback)
        program.write(model.REG_IRQ_ENABLE, 0)
        for value, readback in ((0, 1), (12, 12), (13, 12), (15, 12), (3, 3)):
            program.write(base + model.CTX_RING_SIZE, value)
            program.read(base + model.CTX_RING_SIZE, readback)

        program.comment("byte strobes")
        program.write(base + model.CTX_QUOTA, 0x000F_0011)
        program.write_strb(base + model.CTX_QUOTA, 0x0005_0007, 0x4)
        program.read(base + model.CTX_QUOTA, 0x0005_0011)
        program.write_strb(base + model.CTX_HOMOGRAPHY, 0xAABB_CCDD, 0x9)
        program.read(base + model.CTX_HOMOGRAPHY, 0xAA00_00DD)

        program.comment("commit pending and W1S bits")
        program.write(base + model.CTX_CONTROL, model.CONTROL_COMMIT)
        program.read(base + model.CTX_STATUS, model.STATUS_COMMIT_PENDING, 0x13)
        program.read(base + model.CTX_CONTROL, 0)
        program.write(base + model.CTX_CONTROL, model.CONTROL_RESET)
        program.read(base + model.CTX_STATUS, 0, 0x13)
        program.read(base + model.CTX_HOMOGRAPHY, 0xAA00_00DD)

        program.comment("ENABLE gives RUN, which locks the ring registers and refuses RESET")
        program.write(base + model.CTX_RING_BASE_LO, 0x0001_0000)
        program.write(base + model.CTX_CONTROL, model.CONTROL_ENABLE)
        program.read(base + model.CTX_CONTROL, model.CONTROL_ENABLE)
        program.read(base + model.CTX_STATUS, model.STATE_RUN, 0x113)
        for offset in (model.CTX_RING_BASE_LO, model.CTX_RING_BASE_HI, model.CTX_RING_SIZE):
            program.write_err(base + offset, 0x0002_0000)
        program.write_err(base + model.CTX_CONTROL, model.CONTROL_RESET)
        program.read(base + model.CTX_CONTROL, model.CONTROL_ENABLE)
        program.read(base + model.CTX_RING_BASE_LO, 0x0001_0000)
        program.read(base + model.CTX_RING_SIZE, 3)
        program.write(base + model.CTX_CONTROL, 0)
        program.poll(base + model.CTX_STATUS, model.STATE_IDLE, 0x113, 100)
        program.write(base + model.CTX_RING_BASE_LO, 0x0003_0000)
        program.read(base + model.CTX_RING_BASE_LO, 0x0003_0000)

        program.comment("ABORT in IDLE stops the context, a doorbell is stored, RESET clears both")
        program.write(base + model.CTX_CONTROL, model.CONTROL_ABORT)
        program.poll(base + model.CTX_STATUS, model.STATE_STOPPED, 3, 100)
        program.read(base + model.CTX_EVENT, model.EVENT_STOPPED)
        program.read(base + model.CTX_FAULT_CAUSE, model.FAULT_NONE)
        program.write(base + model.CTX_RING_TAIL, 1)
        program.read(base + model.CTX_RING_TAIL, 1)
        program.read(base + model.CTX_RING_HEAD, 0)
        program.write(base + model.CTX_CONTROL, model.CONTROL_ABORT)
        program.read(base + model.CTX_STATUS, model.STATE_STOPPED, 0x13)
        program.write(base + model.CTX_EVENT, model.EVENT_STOPPED)
        program.read(base + model.CTX_EVENT, 0)
        program.write(base + model.CTX_CONTROL, model.CONTROL_RESET | model.CONTROL_ENABLE)
        program.read(base + model.CTX_STATUS, model.STATE_IDLE, 0x113)
        program.read(base + model.CTX_RING_TAIL, 0)
        program.read(base + model.CTX_CONTROL, 0)
        self.max_cycles = 20_000

    # Output

    def build(self):
        getattr(self, "scenario_" + self.params.get("scenario", "run"))()
        for context in self.contexts:
            if context.runs:
                context.add_memory(self.memory)
        self.program.end()

    def config(self) -> str:
        memory = self.params.get("memory", {})
        lines = [f"variant {self.variant}", f"seed {self.params['seed']}", f"max_cycles {self.max_cycles}"]
        low, high = memory.get("latency", [20, 80])
        lines.append(f"latency {low} {high}")
        lines.append(f"fixed_latency {memory.get('fixed_latency', 0)}")
        for key in ("backpressure", "reorder", "interleave", "raw_hazard"):
            lines.append(f"{key} {memory.get(key, 0)}")
        lines += self.config_extra
        for context in self.contexts:
            for index, window in enumerate(context.windows):
                lines.append(f"window {context.ctx} {index} {window.base:x} {window.limit:x} {window.perm()}")
            quota = context.params.get("quota", [16, 8])
            lines.append(f"quota {context.ctx} {quota[0]} {quota[1]}")
        for context in self.contexts:
            if context.ctx in self.strip_checked and context.params.get("strip_check", True):
                lines.append(context.strip_check())
        return "\n".join(lines) + "\n"

    def write(self, directory: Path):
        directory.mkdir(parents=True, exist_ok=True)
        header = f"# {self.name}: {self.params.get('description', '')}\n"
        (directory / "config.txt").write_text(header + self.config())
        (directory / "program.txt").write_text(header + self.program.text())
        self.memory.write(directory / "memory.txt")
        self.expect.write(directory / "expect.txt", skip_zero=False)


def case_names(ci_only: bool = False) -> list[str]:
    names = []
    for path in sorted(CASE_DIR.glob("*.json")):
        if not ci_only or json.loads(path.read_text()).get("ci", True):
            names.append(path.stem)
    return names


def main(argv: list[str]) -> int:
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--list", action="store_true", help="print the case names")
    parser.add_argument("--ci", action="store_true", help="with --list, only the cases that CI runs")
    parser.add_argument("name", nargs="?")
    parser.add_argument("outdir", nargs="?", type=Path)
    args = parser.parse_args(argv)
    if args.list:
        print("\n".join(case_names(args.ci)))
        return 0
    if args.name is None or args.outdir is None:
        parser.error("NAME and OUTDIR are required")
    path = CASE_DIR / f"{args.name}.json"
    if not path.exists():
        parser.error(f"no case {args.name}")
    case = Case(args.name, json.loads(path.read_text()))
    case.build()
    case.write(args.outdir)
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1:]))
