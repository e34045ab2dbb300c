#!/usr/bin/env python3
"""Writes a top-level test case directory from its parameter file in dv/tests/cases."""

from __future__ import annotations

import argparse
import dataclasses
import json
import re
import sys
from pathlib import Path

import numpy as np

import asw_model as model
import cases_abort_giveup
import cases_boost
import cases_depth
import cases_flow
import cases_flow_order
import cases_isolation_chain
import cases_rate
import cases_ring
import cases_soak
from asw_model import ctx_reg
from cases_scatter import ScatterScenarios

cases_flow.SCENARIOS.update(cases_isolation_chain.SCENARIOS)
cases_flow.SCENARIOS.update(cases_flow_order.SCENARIOS)
cases_flow.SCENARIOS.update(cases_soak.SCENARIOS)
cases_flow.SCENARIOS.update(cases_abort_giveup.SCENARIOS)
cases_flow.SCENARIOS.update(cases_boost.SCENARIOS)
cases_flow.SCENARIOS.update(cases_depth.SCENARIOS)
cases_flow.SCENARIOS.update(cases_rate.SCENARIOS)
cases_flow.SCENARIOS.update(cases_ring.SCENARIOS)

CASE_DIR = Path(__file__).resolve().parents[1] / "tests" / "cases"

REGION = 0x0400_0000
HIGH_REGION = 0x80_0000_0000
GUARD = 0x1000
FAR_DEADLINE = 1 << 40
FAR_INTERVAL = 1 << 20
PAD_CANARY = 0x5A00_0000
HOLE_CANARY = 0xA500_0000
OUTSIDE_OFFSET = 0x0200_0000
# Cycles from ABORT of a context with nothing issued to STOPPED, with room for a descriptor read
HANG_STOP_CYCLES = 2000
# Role quota_at_fetch: commits 40 cycles apart, the last doorbell about 40 cycles before the
# eyes' frame, and doorbell offsets from the end of the commit wait stepping up from -14
QUOTA_AT_FETCH_SPACING = 40
QUOTA_AT_FETCH_LEAD = 1030
QUOTA_AT_FETCH_FIRST = -14
# First unmapped offset of a context block, after the parallax counters
CTX_MAPPED_END = 0xCC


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
            width, height, degrees=spec["degrees"], shift=spec.get("shift", (0.0, 0.0)),
            scale=spec.get("scale", 1.0)))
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
        # The fence word can sit in any 32-bit lane of its beat, with canaries in the others
        self.fence_lane = params.get("fence_lane")
        if self.fence_lane is not None:
            self.fence_addr += 4 * self.fence_lane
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
        # Jobs placed in the ring by memory.txt, the rest are written by the program
        self.ring_jobs: int | None = None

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
            model.Window(self.fence_addr & ~0xFF, self.out_base + self.out_span - 1, False, True),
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
        ring_runs = self.runs if self.ring_jobs is None else self.runs[:self.ring_jobs]
        memory.add(self.ring_base, model.ring_words([run.job.words() for run in ring_runs], self.ring_log2))
        memory.add(self.src_base, self.src_words)
        memory.add(self.field_base, model.field_words(self.field, self.field_pitch))
        out = model.linear_words(self.initial_output(), self.out_pitch, self.pad_canary())
        if self.hole is not None:
            start = (self.hole - self.out_base) // 4
            out[start:start + 64] = self.hole_canary()
        memory.add(self.out_base, out)
        if self.fence_lane is not None:
            memory.add(self.fence_addr & ~31, self.fence_beat_canary())

    def fence_beat_canary(self) -> np.ndarray:
        words = np.uint32(PAD_CANARY) | np.uint32(0xF0000 | self.ctx << 8) | np.arange(8, dtype=np.uint32)
        words[self.fence_lane] = 0
        return words

    def hole_canary(self) -> np.ndarray:
        return np.arange(64, dtype=np.uint32) | np.uint32(HOLE_CANARY)

    def pad_canary(self) -> np.ndarray:
        words = self.out_pitch // 4
        index = np.arange(self.height * words, dtype=np.uint32).reshape(self.height, words)
        return PAD_CANARY | (self.ctx << 20) | (index & 0xFFFFF)

    def add_expected(self, expect: model.MemoryImage, fence_value: int | None):
        """Expected output and fence word; fence_value None leaves the fence word unchecked."""
        expect.add(self.out_base, model.linear_words(self.output(), self.out_pitch, self.pad_canary()))
        if self.fence_lane is not None:
            canary = self.fence_beat_canary()
            if self.fence_lane > 0:
                expect.add(self.fence_addr & ~31, canary[:self.fence_lane])
            if self.fence_lane < 7:
                expect.add(self.fence_addr + 4, canary[self.fence_lane + 1:])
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


def perf_target(params: dict) -> tuple[str, float] | None:
    """The target of a case's PERF line, ["min_rate", R], ["max_rate", R] or ["max_cycles", N]."""
    target = params.get("target")
    return None if target is None else (target[0], target[1])


# Scenarios


class Case(ScatterScenarios):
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
        """Every context runs its job once, optionally under best-effort caps that the memory
        model checks on the contexts' sum."""
        for context in self.contexts:
            context.job()
        prologue(self.program, self.variant, self.irq_mask())
        cap = self.params.get("be_cap")
        if cap:
            assert not any(context.deadline_class for context in self.contexts), "a boost escapes the cap"
            self.program.comment(f"best-effort caps of {cap[0]} reads and {cap[1]} writes")
            self.program.write(model.REG_BE_CAP, cap[0] | (cap[1] << 16))
            mask = sum(1 << context.ctx for context in self.contexts)
            self.config_extra.append(f"shared_cap {mask:x} {cap[0]} {cap[1]}")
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
        self.program.perf_stop(self.params.get("label", self.name), context.width * context.height,
                               perf_target(self.params))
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
        # a stopped context holds no job: its slots were emptied when it began to stop
        self.program.read(ctx_reg(ctx, model.CTX_STATUS), model.STATE_STOPPED, 0x103)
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
        """An error response on one 256-byte block of the victim's source tiles, output rows or
        ring, or a ring that no window covers."""
        spec = self.params["error"]
        victim = self.context(spec["ctx"])
        surface = spec.get("surface", "source")
        response = spec.get("response", "slverr")
        for ctx in self.params.get("exokay", []):
            # EXOKAY on every source and output burst of a context that must complete as with OKAY
            context = self.context(ctx)
            self.config_extra.append(f"error_region {context.src_base:x} "
                                     f"{context.src_base + len(context.src_words) * 4 - 1:x} rd exokay")
            self.config_extra.append(f"error_region {context.out_base:x} "
                                     f"{context.out_base + context.out_span - 1:x} wr exokay")
        if surface == "source":
            tile_x, tile_y = spec["tile"]
            block = victim.src_base + tile_y * victim.src_pitch + tile_x * 256
            self.config_extra.append(f"error_region {block:x} {block + 255:x} rd {response}")
            self.faulting_run(victim, model.FAULT_RESP_RD, block)
        elif surface == "output":
            column, row = spec["block"]
            assert (column + 1) * 64 <= victim.width and row < victim.height
            block = victim.out_base + row * victim.out_pitch + column * 256
            self.config_extra.append(f"error_region {block:x} {block + 255:x} wr {response}")
            self.faulting_run(victim, model.FAULT_RESP_WR, block)
        elif surface == "ring":
            self.config_extra.append(f"error_region {victim.ring_base:x} {victim.ring_base + 127:x} rd {response}")
            self.faulting_run(victim, model.FAULT_RESP_RD, victim.ring_base)
            self.program.read(ctx_reg(victim.ctx, model.CTX_RING_HEAD), 0)
        elif surface == "ring_window":
            victim.windows = victim.windows[1:]
            self.faulting_run(victim, model.FAULT_WINDOW_RD, victim.ring_base)
            self.program.read(ctx_reg(victim.ctx, model.CTX_RING_HEAD), 0)
        else:
            raise ValueError(f"unknown error surface {surface}")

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
        model.program_disable(self.program, ctx, 20_000)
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
                               (model.REG_STREAM_WATCHDOG, 0), (model.REG_FLOW_QUANTUM, 0x0000_2000)):
            program.read(address, value)
        program.read(model.REG_CONFIG, (8 << 8) | (self.variant == "mv"), 0xF01)

        program.comment("context reset values")
        resets = {model.CTX_RING_SIZE: 1, model.CTX_WEIGHT: 1, model.CTX_QUOTA: 0x0008_0010}
        for offset in range(0, CTX_MAPPED_END, 4):
            value = resets.get(offset, 0)
            if model.CTX_HOMOGRAPHY <= offset < model.CTX_HOMOGRAPHY + 4 * len(model.IDENTITY):
                value = model.IDENTITY[(offset - model.CTX_HOMOGRAPHY) // 4]
            if model.CTX_WINDOW <= offset < model.CTX_HOMOGRAPHY and offset % 16 == 8:
                value = 0xFF
            program.read(base + offset, value)

        program.comment("read-only and unmapped addresses")
        for address in (model.REG_ID, model.REG_CONFIG, model.REG_STATUS, base + model.CTX_RING_HEAD,
                        base + model.CTX_STATUS, base + model.CTX_FENCE, base + model.CTX_FAULT_CAUSE,
                        base + model.CTX_MISS_COUNT, base + cases_depth.CTX_PARALLAX_SATURATED,
                        base + cases_depth.CTX_PARALLAX_NEAR):
            program.write_err(address, 0xFFFF_FFFF)
        program.read(model.REG_ID, model.ID_VALUE)
        for address in (0x028, 0x0FC, base + CTX_MAPPED_END, base + 0xFC, 0x900, 0xFFFC):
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
                (model.REG_FLOW_QUANTUM, 0xFFFF_FFFF, 0x00FF_FFFF),
                (model.REG_BE_CAP, 0x0010_0020, 0x0010_0020)):
            program.write(address, value)
            program.read(address, readback)
        program.write(model.REG_IRQ_ENABLE, 0)
        program.write(model.REG_FLOW_QUANTUM, 0x0000_2000)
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

    # Paced scenarios

    def worst_latency(self) -> int:
        memory = self.params.get("memory", {})
        return memory.get("fixed_latency") or memory.get("latency", [20, 80])[1]

    def outside_windows(self, context: Context) -> int:
        """Output base that no window of the context covers, 1 MiB aligned."""
        base = context.region + OUTSIDE_OFFSET
        assert context.out_span <= 1 << 20
        for window in context.windows:
            assert base + context.out_span <= window.base or base > window.limit
        return base

    def eye_plan(self, eyes: list[Context], others: list[Context]) -> dict:
        """Deadlines of periodic eye frames, from a strip allowance and the specified blocking term.

        Eye e's strip s is due at its doorbell plus lead, e strip allowances and s intervals, so
        the eyes alternate strip by strip. lead covers the descriptor fetch, the blocking term
        of the best-effort contexts, which bounds the delay of the strip's output as well
        as its start, and the strip's own work."""
        spec = self.params.get("eyes", {})
        latency = self.worst_latency()
        eye = eyes[0]
        assert all((c.width, c.height, c.strip_rows) == (eye.width, eye.height, eye.strip_rows) for c in eyes)
        quotas = [c.params.get("quota", [16, 8]) for c in others] or [[16, 8]]
        strip = int(eye.width * eye.strip_rows / spec.get("pixels_per_clock", 2.0)) + 2 * latency + 200
        interval = len(eyes) * strip
        blocking = max(model.blocking_term(reads, writes, latency) for reads, writes in quotas)
        lead = latency + 100 + blocking + strip
        strips = -(-eye.height // eye.strip_rows)
        last = lead + (len(eyes) - 1) * strip + (strips - 1) * interval
        check = last + latency + 400
        return {"strip": strip, "interval": interval, "blocking": blocking, "lead": lead, "check": check,
                "period": spec.get("period", check + 100 + 8 * len(eyes))}

    def scenario_isolation(self):
        """Eyes submit periodic frames with per-strip deadlines while best-effort contexts flood,
        stall on their bucket, wait behind an ineligible descriptor fetch, fault, or get quotas of
        0 committed as their descriptor read is presented; an optional window measures the
        best-effort contexts' bytes."""
        params = self.params
        program = self.program
        eyes = [c for c in self.contexts if c.params.get("role") == "eye"]
        others = [c for c in self.contexts if c.params.get("role") != "eye"]
        roles = {c.ctx: c.params.get("role", "flood") for c in others}
        measure = params.get("measure")
        aborted = set(measure.get("abort", [])) if measure else set()
        progress = params.get("progress", [])
        assert not (progress and measure), "progress and measure both restart the byte counts"
        frames = params.get("eyes", {}).get("frames", 0) if eyes else 0
        for eye in eyes:
            assert frames < (1 << eye.ring_log2)

        # Best-effort jobs
        for context in others:
            count = context.params.get("jobs", 1)
            assert count < (1 << context.ring_log2)
            for index in range(count):
                if roles[context.ctx] == "blocked" and index == 0:
                    # A fence value that nothing signals
                    context.job(wait=True, wait_value=1)
                elif roles[context.ctx] == "hang" and index == 0:
                    # Waits for the signal of the next descriptor, which cannot be decoded while
                    # this job holds the warp slot
                    context.job(wait=True, wait_value=1, signal=False)
                elif roles[context.ctx] == "fault" and index == count - 1:
                    context.job(out_base=self.outside_windows(context))
                else:
                    context.job()
            if roles[context.ctx] == "blocked":
                context.untouched = True
                for run in context.runs:
                    run.writes_output = False
            writes = sum(run.writes_output for run in context.runs)
            if writes == 1 and context.ctx not in aborted:
                self.strip_checked.add(context.ctx)

        eye_mask = sum(1 << eye.ctx for eye in eyes if eye.irq)
        prologue(program, self.variant, eye_mask)
        for context in self.contexts:
            model.program_context(program, context.setup())
        program.comment("best-effort doorbells")
        for context in others:
            if roles[context.ctx] != "quota_at_fetch":
                model.program_doorbell(program, context.ctx, len(context.runs))

        plan = self.eye_plan(eyes, others) if eyes else {}
        if plan:
            program.comment("eye frames every {period} cycles, strips due from {lead} cycles after the doorbell "
                            "every {interval}, blocking term {blocking}".format(**plan))
        begin = program.cycle + params.get("settle", 2000)
        events = []
        for frame in range(frames):
            events.append((begin + frame * plan["period"], 1, "frame", frame))
            events.append((begin + frame * plan["period"] + plan["check"], 2, "check", frame))
        held = [c for c in others if roles[c.ctx] == "quota_at_fetch"]
        if held:
            for frame in range(frames):
                start = begin + frame * plan["period"]
                events.append((start - QUOTA_AT_FETCH_LEAD - QUOTA_AT_FETCH_SPACING * len(held), 0,
                               "quota_at_fetch", frame))
                events.append((start + plan["check"], 3, "quota_back", frame))
        if "release_frame" in params:
            events.append((begin + params["release_frame"] * plan["period"] - 20, 0, "release", 0))
        recover = params.get("recover")
        if recover:
            events.append((begin + recover["frame"] * plan["period"] + plan["lead"] // 2, 3, "recover", 0))
        if measure:
            opened = begin + measure.get("start_after", 0)
            events.append((opened, 0, "bytes_start", 0))
            events.append((opened + measure["window"], 0, "bytes_within", 0))
            if aborted:
                events.append((opened + measure["window"], 0, "abort", 0))
                events.append((opened + measure["window"] + 20_000, 0, "stopped", 0))

        for time, _, action, frame in sorted(events, key=lambda event: event[:2]):
            program.wait_until(time)
            if action == "frame":
                program.comment(f"eye frame {frame}")
                for index, eye in enumerate(eyes):
                    eye.job(deadline=program.cycle + plan["lead"] + index * plan["strip"],
                            interval=plan["interval"])
                    model.program_doorbell(program, eye.ctx, frame + 1)
                if progress:
                    program.bytes_start()
            elif action == "check":
                program.comment(f"eye frame {frame} complete and signalled")
                for eye in eyes:
                    program.read(ctx_reg(eye.ctx, model.CTX_FENCE), frame + 1)
                if eye_mask:
                    program.read(model.REG_IRQ_STATUS, eye_mask, eye_mask)
                    for eye in eyes:
                        if eye.irq:
                            program.read(ctx_reg(eye.ctx, model.CTX_EVENT), model.EVENT_FENCE,
                                         model.EVENT_FENCE | model.EVENT_MISS)
                            program.write(ctx_reg(eye.ctx, model.CTX_EVENT), model.EVENT_FENCE)
                    program.read(model.REG_IRQ_STATUS, 0, eye_mask)
                for eye in eyes:
                    program.frame(eye.ctx)
                if progress:
                    # Jobs of one strip each, so the fences count strips
                    for ctx in progress:
                        program.report(f"{self.name}_frame{frame}_ctx{ctx}_fence", ctx_reg(ctx, model.CTX_FENCE))
                    program.bytes_report(f"{self.name}_frame{frame}", progress)
            elif action == "release":
                program.comment("bucket off for the stalled contexts, loaded when the next eye frame "
                                "makes them suspend and resume")
                for context in others:
                    if roles[context.ctx] == "overlay":
                        program.write(ctx_reg(context.ctx, model.CTX_CLASS), 0)
                        model.program_commit(program, context.ctx)
                        program.read(ctx_reg(context.ctx, model.CTX_STATUS), model.STATUS_COMMIT_PENDING,
                                     model.STATUS_COMMIT_PENDING)
            elif action == "quota_at_fetch":
                self.quota_at_fetch(held, frame)
            elif action == "quota_back":
                program.comment("quotas back for the contexts whose read was bounced")
                for context in held:
                    quota = context.params.get("quota", [16, 8])
                    program.write(ctx_reg(context.ctx, model.CTX_QUOTA), quota[0] | (quota[1] << 16))
                    model.program_commit(program, context.ctx)
            elif action == "recover":
                self.recover_hang(self.context(recover["ctx"]), recover.get("reset_first", False))
            elif action == "bytes_start":
                program.comment("measurement window opens")
                program.bytes_start()
            elif action == "bytes_within":
                program.comment(f"bytes over {measure['window']} cycles")
                program.bytes_within(measure.get("percent", 10), measure["contexts"])
            elif action == "abort":
                for ctx in sorted(aborted):
                    program.write(ctx_reg(ctx, model.CTX_CONTROL), model.CONTROL_ENABLE | model.CONTROL_ABORT)
            elif action == "stopped":
                for ctx in sorted(aborted):
                    program.read(ctx_reg(ctx, model.CTX_STATUS), model.STATE_STOPPED, 3)
                    program.read(ctx_reg(ctx, model.CTX_FAULT_CAUSE), model.FAULT_NONE, 0xF)

        # Completion
        budget = self.budget()
        program.comment("completion")
        for context in others:
            role = roles[context.ctx]
            ctx = context.ctx
            if role == "blocked":
                program.read(ctx_reg(ctx, model.CTX_RING_HEAD), 1)
                program.write(ctx_reg(ctx, model.CTX_CONTROL), model.CONTROL_ENABLE | model.CONTROL_ABORT)
                self.stopped_checks(context, model.FAULT_NONE, None)
                program.read(ctx_reg(ctx, model.CTX_RING_HEAD), 1)
                context.add_expected(self.expect, 0)
            elif role == "fault":
                bad = context.runs[-1].job.out_base
                program.poll(ctx_reg(ctx, model.CTX_STATUS), model.STATE_STOPPED, 3, budget)
                program.read(ctx_reg(ctx, model.CTX_FAULT_CAUSE), model.FAULT_WINDOW_WR, 0xF)
                program.read(ctx_reg(ctx, model.CTX_FAULT_ADDR_LO), bad & 0xFFFF_FFFF, 0xFFF0_0000)
                program.read(ctx_reg(ctx, model.CTX_FAULT_ADDR_HI), bad >> 32, 0xFF)
                program.read(ctx_reg(ctx, model.CTX_FENCE), len(context.runs) - 1)
                program.read(ctx_reg(ctx, model.CTX_EVENT), model.EVENT_FAULT | model.EVENT_STOPPED,
                             model.EVENT_FAULT | model.EVENT_STOPPED)
                context.add_expected(self.expect, None)
            elif ctx in aborted:
                program.poll(ctx_reg(ctx, model.CTX_STATUS), model.STATE_STOPPED, 3, budget)
                program.read(ctx_reg(ctx, model.CTX_FAULT_CAUSE), model.FAULT_NONE, 0xF)
                context.add_expected(self.expect, None)
            elif role == "hang":
                # One new job after the recovery
                model.program_wait_fence(program, ctx, 1, budget)
                context.add_expected(self.expect, 1)
            else:
                model.program_wait_fence(program, ctx, len(context.runs), budget)
                context.add_expected(self.expect, len(context.runs))
        model.program_wait_idle(program, budget)
        for eye in eyes:
            program.read(ctx_reg(eye.ctx, model.CTX_MISS_COUNT), 0)
            program.read(ctx_reg(eye.ctx, model.CTX_EVENT), 0, model.EVENT_MISS | model.EVENT_FAULT)
            program.read(ctx_reg(eye.ctx, model.CTX_FAULT_CAUSE), model.FAULT_NONE, 0xF)
            eye.add_expected(self.expect, frames)
            self.strip_checked.add(eye.ctx)
        for context in others:
            if roles[context.ctx] in ("overlay", "flood", "quota_at_fetch") and context.ctx not in aborted:
                program.read(ctx_reg(context.ctx, model.CTX_STATUS), 0, model.STATUS_JOBS)
                program.read(ctx_reg(context.ctx, model.CTX_FAULT_CAUSE), model.FAULT_NONE, 0xF)
                program.read(ctx_reg(context.ctx, model.CTX_MISS_COUNT), 0)
            if roles[context.ctx] == "overlay":
                program.read(ctx_reg(context.ctx, model.CTX_STATUS), 0, model.STATUS_COMMIT_PENDING)
        end = max([time for time, *_ in events] or [begin])
        self.max_cycles = end + 3 * budget

    def quota_at_fetch(self, held: list[Context], frame: int):
        """Commits quotas of 0 for each held context and rings its doorbell so that the descriptor
        read is presented in the cycles around the commit's load. The offsets of the doorbell from
        the end of the commit wait step by one cycle from context to context and frame to frame,
        so the case sweeps the read across the load."""
        program = self.program
        program.comment(f"frame {frame}: quotas of 0 committed as the descriptor reads are presented")
        commits = []
        for index, context in enumerate(held):
            program.write(ctx_reg(context.ctx, model.CTX_QUOTA), 0)
            commits.append(program.cycle)
            model.program_commit(program, context.ctx)
            program.wait_until(commits[0] + QUOTA_AT_FETCH_SPACING * (index + 1))
        for index, context in enumerate(held):
            offset = QUOTA_AT_FETCH_FIRST + frame * len(held) + index
            program.wait_until(commits[index] + model.COMMIT_WAIT_CYCLES + offset)
            program.comment(f"context {context.ctx}: doorbell {offset} cycles after the commit wait")
            model.program_doorbell(program, context.ctx, frame + 1)

    def recover_hang(self, context: Context, reset_first: bool):
        """Ends a fence hang the way the specification leaves to software: ABORT drops the waiting
        job and the descriptor behind it, RESET returns the stopped context to IDLE with its ring
        pointers and fence at zero, and a new job is written at ring index 0 and rung."""
        program = self.program
        ctx = context.ctx
        program.comment(f"context {ctx} hangs on its own later fence")
        program.read(ctx_reg(ctx, model.CTX_STATUS), model.STATE_RUN | model.STATUS_JOBS, 0x103)
        program.read(ctx_reg(ctx, model.CTX_RING_HEAD), 1)
        program.read(ctx_reg(ctx, model.CTX_FENCE), 0)
        if reset_first:
            program.comment("RESET is refused while the context is RUN, also once it is paused")
            program.write_err(ctx_reg(ctx, model.CTX_CONTROL), model.CONTROL_RESET)
            program.write(ctx_reg(ctx, model.CTX_CONTROL), 0)
            program.write_err(ctx_reg(ctx, model.CTX_CONTROL), model.CONTROL_RESET)
            program.read(ctx_reg(ctx, model.CTX_STATUS), model.STATE_RUN | model.STATUS_JOBS, 0x103)
            program.read(ctx_reg(ctx, model.CTX_RING_HEAD), 1)
        program.comment("abort ends the hang")
        program.write(ctx_reg(ctx, model.CTX_CONTROL), model.CONTROL_ABORT)
        program.wait(HANG_STOP_CYCLES)
        program.read(ctx_reg(ctx, model.CTX_STATUS), model.STATE_STOPPED, 0x103)
        program.read(ctx_reg(ctx, model.CTX_EVENT), model.EVENT_STOPPED, 0xF)
        program.read(ctx_reg(ctx, model.CTX_RING_HEAD), 1)
        program.read(ctx_reg(ctx, model.CTX_FENCE), 0)
        program.read(ctx_reg(ctx, model.CTX_FAULT_CAUSE), model.FAULT_NONE, 0xF)
        program.comment("context reset, a new job at ring index 0")
        program.write(ctx_reg(ctx, model.CTX_CONTROL), model.CONTROL_RESET)
        program.read(ctx_reg(ctx, model.CTX_STATUS), model.STATE_IDLE, 0x113)
        for offset in (model.CTX_RING_HEAD, model.CTX_RING_TAIL, model.CTX_FENCE, model.CTX_EVENT):
            program.read(ctx_reg(ctx, offset), 0)
        job = dataclasses.replace(context.runs[0].job, wait=False, wait_value=0, signal=True)
        for index, word in enumerate(job.words()):
            program.mem_write(context.ring_base + 4 * index, word)
        program.write(ctx_reg(ctx, model.CTX_CONTROL), model.CONTROL_ENABLE)
        model.program_doorbell(program, ctx, 1)

    def scenario_suspend_commit(self):
        """A best-effort strip 0 that needs far longer than the commit delay, even at four pixels
        a clock, is suspended by an eye job. A new homography committed while it waits is loaded
        by the register block's wait or at the resume, and the rest of strip 0 keeps the old matrix
        either way, while the later strips take the new one. A commit landing at any time before
        strip 1 starts gives the same frame."""
        program = self.program
        eye = next(c for c in self.contexts if c.params.get("role") == "eye")
        suspended = next(c for c in self.contexts if c.params.get("role") != "eye")
        second = make_pose(self.params["second_pose"], self.rng, suspended.width, suspended.height)
        settle = self.params.get("settle", 1500)
        commit_after = self.params["commit_after"]
        assert settle + commit_after + 100 < suspended.width * suspended.strip_rows // 4
        run = suspended.job()
        strips = run.job.strips
        run.expected = model.warp_frame(
            suspended.texels, suspended.fmt, None if suspended.zero_field else suspended.field, None,
            suspended.strip_rows, [suspended.homography] + [second] * (strips - 1))
        budget = self.budget()

        prologue(program, self.variant)
        for context in (eye, suspended):
            model.program_context(program, context.setup())
        model.program_doorbell(program, suspended.ctx, 1)
        program.wait(settle)
        program.comment("eye job, which suspends best-effort strip 0 at a row segment end")
        eye.job()
        model.program_doorbell(program, eye.ctx, 1)
        program.wait(commit_after)
        program.comment("new homography committed while strip 0 is suspended")
        model.program_homography(program, suspended.ctx, second)
        model.program_commit(program, suspended.ctx)
        program.read(ctx_reg(suspended.ctx, model.CTX_STATUS), model.STATUS_COMMIT_PENDING | model.STATE_RUN,
                     model.STATUS_COMMIT_PENDING | 3)
        model.program_wait_fence(program, eye.ctx, 1, budget)
        program.comment("the commit is loaded once the eye job is done")
        program.wait(50)
        program.read(ctx_reg(suspended.ctx, model.CTX_STATUS), 0, model.STATUS_COMMIT_PENDING)
        program.frame(eye.ctx)
        program.comment("second eye job, which may suspend a strip with the new snapshot")
        eye.job()
        model.program_doorbell(program, eye.ctx, 2)
        finish(program, [eye, suspended], {eye.ctx: 2, suspended.ctx: 1}, budget)
        eye.add_expected(self.expect, 2)
        suspended.add_expected(self.expect, 1)
        self.strip_checked.update((eye.ctx, suspended.ctx))
        self.max_cycles = 3 * budget

    def scenario_dependent(self):
        """Three warp jobs in a chain, each reading the previous output as its tiled source,
        under a memory that serves reads ahead of unacknowledged writes."""
        program = self.program
        first, second = self.contexts
        spec = self.params["chain"]
        middle_width, middle_height = spec["middle"]

        # Job A: first context's own source to its output, which job B reads as tiles
        run_a = first.job()
        middle_pitch = middle_width * 4
        assert middle_pitch % 256 == 0
        middle_span = middle_height * middle_pitch
        middle_base = first.allocator.take(middle_span)
        texels_b = model.linear_as_tiled(run_a.expected, middle_width, middle_height)
        pose_b = first.homography
        middle = model.warp_frame(texels_b, first.fmt, None, pose_b, first.strip_rows)
        job_b = model.WarpJob(
            width=middle_width, height=middle_height, fmt=first.fmt, strip_rows=first.strip_rows,
            src_base=first.out_base, src_pitch=middle_width // 8 * 256,
            field_base=first.field_base, field_pitch=first.field_pitch,
            out_base=middle_base, out_pitch=middle_pitch, zero_field=True, wait=True, wait_value=1,
            deadline=FAR_DEADLINE, strip_interval=FAR_INTERVAL)
        first.runs.append(JobRun(job_b, pose_b, middle, 0, False))
        first.untouched = True
        first.windows = [
            model.Window(first.ring_base, first.field_base + first.field_span - 1, True, False),
            model.Window(first.fence_addr, first.out_base + first.out_span - 1, True, True),
            model.Window(middle_base, middle_base + middle_span - 1, False, True),
        ]

        # Job C: second context reads job B's output as tiles
        texels_c = model.linear_as_tiled(middle, second.width, second.height)
        last = model.warp_frame(texels_c, second.fmt, None, second.homography, second.strip_rows)
        job_c = model.WarpJob(
            width=second.width, height=second.height, fmt=second.fmt, strip_rows=second.strip_rows,
            src_base=middle_base, src_pitch=second.width // 8 * 256,
            field_base=second.field_base, field_pitch=second.field_pitch,
            out_base=second.out_base, out_pitch=second.out_pitch, zero_field=True,
            deadline=FAR_DEADLINE, strip_interval=FAR_INTERVAL)
        second.runs.append(JobRun(job_c, second.homography, last, 0))
        second.untouched = True
        second.windows = [
            model.Window(second.ring_base, second.ring_base + max(256, (1 << second.ring_log2) * 128) - 1,
                         True, False),
            model.Window(middle_base, middle_base + middle_span - 1, True, False),
            model.Window(second.fence_addr, second.out_base + second.out_span - 1, False, True),
        ]
        budget = self.budget() + model.warp_cycles(middle_width, middle_height)

        prologue(program, self.variant)
        start(program, [first, second], {first.ctx: 2, second.ctx: 0})
        program.comment("job B waits for job A's fence, and job C starts once software sees job B's")
        model.program_wait_fence(program, first.ctx, 2, budget)
        model.program_doorbell(program, second.ctx, 1)
        finish(program, [first, second], {first.ctx: 2, second.ctx: 1}, budget)

        canary = np.uint32(HOLE_CANARY) | np.arange(middle_span // 4, dtype=np.uint32) & np.uint32(0xFFFFF)
        self.memory.add(middle_base, canary)
        self.expect.add(middle_base, middle.reshape(-1))
        first.add_expected(self.expect, 2)
        second.add_expected(self.expect, 1)
        self.strip_checked.update((first.ctx, second.ctx))
        self.config_extra.append(f"strip_check {first.ctx} {middle_base:x} {middle_pitch:x} {middle_width:x} "
                                 f"{middle_height:x} {first.strip_rows:x}")
        self.max_cycles = 3 * budget

    def scenario_tie(self):
        """Equal deadlines behind a running strip go to the lower context number, equal deadlines
        at a strip boundary go to the holder, and a deadline just below 2^64 is earlier than
        a far one and already late."""
        program = self.program
        blocker, low, holder, wrapped, far = (self.context(ctx) for ctx in self.params["roles"])
        tie = FAR_DEADLINE
        later = 2 * FAR_DEADLINE
        wrap = (1 << 64) - self.params.get("wrap_before", 1000)
        budget = self.budget()
        settle = self.params.get("settle", 1000)

        def fence(context, value):
            model.program_wait_fence(program, context.ctx, value, budget)

        prologue(program, self.variant)
        for context in self.contexts:
            model.program_context(program, context.setup())

        program.comment("equal deadlines behind the blocker's strip: the lower context number first")
        blocker.job(deadline=FAR_DEADLINE // 2, interval=0)
        holder.job(deadline=tie, interval=0)
        low.job(deadline=tie, interval=0)
        model.program_doorbell(program, blocker.ctx, 1)
        program.wait(settle)
        model.program_doorbell(program, holder.ctx, 1)
        model.program_doorbell(program, low.ctx, 1)
        fence(low, 1)
        program.read(ctx_reg(holder.ctx, model.CTX_FENCE), 0)
        fence(holder, 1)
        fence(blocker, 1)

        program.comment("equal deadlines at a strip boundary: the holder keeps the unit")
        for context in (holder, low, blocker):
            program.frame(context.ctx)
        holder.job(deadline=later - FAR_INTERVAL, interval=FAR_INTERVAL)
        low.job(deadline=later, interval=0)
        model.program_doorbell(program, holder.ctx, 2)
        program.wait(self.params.get("holder_lead", 400))
        model.program_doorbell(program, low.ctx, 2)
        fence(holder, 2)
        program.read(ctx_reg(low.ctx, model.CTX_FENCE), 1)
        fence(low, 2)

        program.comment("a deadline just below 2^64 is earlier than a far one, and its first strip is late")
        blocker.job(deadline=FAR_DEADLINE // 2, interval=0)
        far.job(deadline=tie, interval=0)
        wrapped.job(deadline=wrap, interval=FAR_INTERVAL)
        assert wrapped.runs[0].job.strips == 2
        # The watchdog ends the case before the second strip's deadline after the wrap
        assert model.is_late(0, wrap) and not model.is_late(4 * budget, wrap + FAR_INTERVAL)
        model.program_doorbell(program, blocker.ctx, 2)
        program.wait(settle)
        model.program_doorbell(program, far.ctx, 1)
        model.program_doorbell(program, wrapped.ctx, 1)
        fence(wrapped, 1)
        program.read(ctx_reg(far.ctx, model.CTX_FENCE), 0)
        fence(far, 1)
        fence(blocker, 2)

        model.program_wait_idle(program, budget)
        for context in self.contexts:
            misses = 1 if context is wrapped else 0
            program.read(ctx_reg(context.ctx, model.CTX_MISS_COUNT), misses)
            program.read(ctx_reg(context.ctx, model.CTX_EVENT), model.EVENT_MISS if misses else 0,
                         model.EVENT_MISS | model.EVENT_FAULT)
            program.read(ctx_reg(context.ctx, model.CTX_FAULT_CAUSE), model.FAULT_NONE, 0xF)
            context.add_expected(self.expect, len(context.runs))
            self.strip_checked.add(context.ctx)
        self.max_cycles = 4 * budget

    def scenario_time_wrap(self):
        """Eye frames run while the time base crosses 2^64, beside a best-effort flood. The
        early job is due after the wrap and completes before it, so it is on time. The late
        job's first strip is due before the wrap and completes after it, so it is late."""
        params = self.params
        program = self.program
        eyes = [c for c in self.contexts if c.params.get("role") == "eye"]
        flood = [c for c in self.contexts if c.params.get("role") == "flood"]
        early = next(c for c in self.contexts if c.params.get("role") == "early")
        late = next(c for c in self.contexts if c.params.get("role") == "late")
        frames = params["eyes"]["frames"]
        plan = self.eye_plan(eyes, flood)
        budget = self.budget()
        for context in flood:
            for _ in range(context.params.get("jobs", 1)):
                context.job()

        # i_time is time_start plus the cycle, and crosses 2^64 between two eye strips of the wrap frame
        begin = program.cycle + params.get("settle", 2000)
        frames_begin = begin + params["early_room"]
        wrap_cycle = (frames_begin + params["wrap_frame"] * plan["period"] + plan["lead"]
                      + 2 * plan["interval"] - plan["interval"] // 4)
        time_start = (1 << 64) - wrap_cycle
        self.config_extra.append(f"time_start {time_start:x}")

        def time_of(cycle: int) -> int:
            return (time_start + cycle) & model.TIME_MASK

        late.event_enable = model.EVENT_MISS
        prologue(program, self.variant, 1 << late.ctx)
        for context in self.contexts:
            model.program_context(program, context.setup())
        program.comment("best-effort doorbells")
        for context in flood:
            model.program_doorbell(program, context.ctx, len(context.runs))

        program.wait_until(begin)
        program.comment(f"early job due {params['early_after']} cycles after the wrap at cycle {wrap_cycle}")
        early.job(deadline=time_of(wrap_cycle + params["early_after"]), interval=FAR_INTERVAL)
        model.program_doorbell(program, early.ctx, 1)
        program.wait_until(frames_begin - 100)
        program.comment("the early job completed before the wrap")
        program.read(ctx_reg(early.ctx, model.CTX_FENCE), 1)
        program.read(ctx_reg(early.ctx, model.CTX_MISS_COUNT), 0)

        for frame in range(frames):
            start_cycle = frames_begin + frame * plan["period"]
            program.wait_until(start_cycle)
            program.comment(f"eye frame {frame}, strips due from time {time_of(start_cycle + plan['lead']):x}")
            for index, eye in enumerate(eyes):
                eye.job(deadline=time_of(program.cycle + plan["lead"] + index * plan["strip"]),
                        interval=plan["interval"])
                model.program_doorbell(program, eye.ctx, frame + 1)
            program.wait_until(start_cycle + plan["check"])
            program.comment(f"eye frame {frame} complete, no strip late")
            for eye in eyes:
                program.read(ctx_reg(eye.ctx, model.CTX_FENCE), frame + 1)
                program.read(ctx_reg(eye.ctx, model.CTX_MISS_COUNT), 0)
                program.frame(eye.ctx)
            for context in flood:
                program.report(f"{self.name}_frame{frame}_ctx{context.ctx}_fence", ctx_reg(context.ctx, model.CTX_FENCE))
        assert program.cycle > wrap_cycle

        program.comment(f"late job, due {params['late_before']} cycles before the wrap, rung after it")
        late.job(deadline=time_of(wrap_cycle - params["late_before"]), interval=FAR_INTERVAL)
        assert late.runs[0].job.strips == 2
        model.program_doorbell(program, late.ctx, 1)
        program.comment("the late strip's miss raises the interrupt")
        program.wait_irq(budget)
        program.read(model.REG_IRQ_STATUS, 1 << late.ctx, 0x3FF)
        program.read(ctx_reg(late.ctx, model.CTX_MISS_COUNT), 1)
        program.write(ctx_reg(late.ctx, model.CTX_EVENT), model.EVENT_MISS)
        program.read(model.REG_IRQ_STATUS, 0, 0x3FF)

        program.comment("completion")
        for context in flood + [late]:
            model.program_wait_fence(program, context.ctx, len(context.runs), budget)
        model.program_wait_idle(program, budget)
        for context in self.contexts:
            # The late job's MISS event was cleared after its interrupt
            misses = 1 if context is late else 0
            program.read(ctx_reg(context.ctx, model.CTX_MISS_COUNT), misses)
            program.read(ctx_reg(context.ctx, model.CTX_EVENT), 0, model.EVENT_MISS | model.EVENT_FAULT)
            program.read(ctx_reg(context.ctx, model.CTX_FAULT_CAUSE), model.FAULT_NONE, 0xF)
            context.add_expected(self.expect, len(context.runs))
        self.strip_checked.update(eye.ctx for eye in eyes)
        self.max_cycles = frames_begin + frames * plan["period"] + 3 * budget

    def scenario_ring_wrap(self):
        """Jobs of one context over consecutive row bands, rung in batches that carry the ring
        index past its end. The program writes the later descriptors into the ring once the
        entries are free, and the last doorbell gives a tail above the ring size."""
        program = self.program
        context = self.contexts[0]
        entries = 1 << context.ring_log2
        batches = self.params["batches"]
        rows = context.height // sum(batches)
        for index in range(sum(batches)):
            context.job(first_row=index * rows, rows=rows)
        context.ring_jobs = batches[0]
        budget = self.budget()

        prologue(program, self.variant)
        model.program_context(program, context.setup())
        pause = self.params.get("pause", 0)
        if pause:
            program.comment("global enable clear: the doorbell fetches nothing until it is set again")
            program.write(model.REG_CONTROL, 0)
        done = 0
        for number, batch in enumerate(batches):
            assert batch < entries
            program.comment(f"batch {number}: ring entries {done % entries} to {(done + batch - 1) % entries}")
            if number > 0:
                for index in range(done, done + batch):
                    entry = context.ring_base + (index % entries) * model.DESC_BYTES
                    for offset, word in enumerate(context.runs[index].job.words()):
                        program.mem_write(entry + 4 * offset, word)
            done += batch
            last = number == len(batches) - 1
            tail = done % entries + (entries if last else 0)
            model.program_doorbell(program, context.ctx, tail)
            if pause and number == 0:
                program.wait(pause)
                program.read(ctx_reg(context.ctx, model.CTX_RING_HEAD), 0)
                program.read(ctx_reg(context.ctx, model.CTX_STATUS), model.STATE_RUN, 0x103)
                program.read(ctx_reg(context.ctx, model.CTX_FENCE), 0)
                program.write(model.REG_CONTROL, 1)
            model.program_wait_fence(program, context.ctx, done, budget)
            program.read(ctx_reg(context.ctx, model.CTX_RING_HEAD), done % entries)
        finish(program, [context], {context.ctx: done}, budget)
        context.add_expected(self.expect, done)
        self.strip_checked.add(context.ctx)
        self.max_cycles = 3 * budget

    def scenario_protocol(self):
        """B responses for IDs with no write outstanding, first with the interrupt masked and
        then enabled, while every context runs its job, which must not notice them."""
        program = self.program
        for context in self.contexts:
            context.job()
        stray = self.params["stray_id"]
        assert all(context.ctx != stray >> 3 for context in self.contexts)
        budget = self.budget()
        prologue(program, self.variant)
        start(program, self.contexts)
        program.wait(self.params.get("first_after", 500))
        program.comment(f"B response for ID {stray:02x} with the interrupt masked")
        program.stray_b(stray)
        program.wait(20)
        program.read(model.REG_IRQ_STATUS, model.IRQ_AXI_PROTOCOL, model.IRQ_AXI_PROTOCOL)
        program.write(model.REG_IRQ_STATUS, model.IRQ_AXI_PROTOCOL)
        program.read(model.REG_IRQ_STATUS, 0, model.IRQ_AXI_PROTOCOL)
        program.comment("the same with the interrupt enabled")
        program.write(model.REG_IRQ_ENABLE, model.IRQ_AXI_PROTOCOL)
        program.wait(self.params.get("second_after", 1000))
        program.stray_b(stray)
        program.wait_irq(200)
        program.read(model.REG_IRQ_STATUS, model.IRQ_AXI_PROTOCOL, model.IRQ_AXI_PROTOCOL)
        program.write(model.REG_IRQ_STATUS, model.IRQ_AXI_PROTOCOL)
        program.read(model.REG_IRQ_STATUS, 0, 0x3FF)
        finish(program, self.contexts, {c.ctx: 1 for c in self.contexts}, budget)
        for context in self.contexts:
            context.add_expected(self.expect, 1)
            self.strip_checked.add(context.ctx)
        self.max_cycles = 3 * budget

    # Output

    def build(self):
        scenario = self.params.get("scenario", "run")
        if hasattr(self, "scenario_" + scenario):
            getattr(self, "scenario_" + scenario)()
        elif scenario in cases_flow.SCENARIOS:
            cases_flow.SCENARIOS[scenario].__get__(self)()
        else:
            # Stream and isolation scenarios live in their own modules and may add files
            import cases_isolation
            import cases_meet
            import cases_stream
            self.extra_files = {}
            {**cases_stream.SCENARIOS, **cases_isolation.SCENARIOS, **cases_meet.SCENARIOS}[scenario](self)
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
        boostable = model.boostable([c.deadline_class for c in self.contexts])
        for context in self.contexts:
            for index, window in enumerate(context.windows):
                lines.append(f"window {context.ctx} {index} {window.base:x} {window.limit:x} {window.perm()}")
            quota = model.memory_quota(context.params.get("quota", [16, 8]), context.deadline_class, boostable)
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
        for name, text in getattr(self, "extra_files", {}).items():
            (directory / name).write_text(text)


def case_names(ci_only: bool = False) -> list[str]:
    names = []
    for path in sorted(CASE_DIR.glob("*.json")):
        if not ci_only or json.loads(path.read_text()).get("ci", True):
            names.append(path.stem)
    return names


def case_params(name: str) -> dict | None:
    """The parameters of a case. A seeded case NAME_sN takes NAME.json with seed N."""
    path = CASE_DIR / f"{name}.json"
    if path.exists():
        return json.loads(path.read_text())
    match = re.fullmatch(r"(.+)_s(\d+)", name)
    if match and (CASE_DIR / f"{match[1]}.json").exists():
        params = json.loads((CASE_DIR / f"{match[1]}.json").read_text())
        if params.get("seeded"):
            return dict(params, seed=int(match[2]))
    return None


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
    params = case_params(args.name)
    if params is None:
        parser.error(f"no case {args.name}")
    case = Case(args.name, params)
    case.build()
    case.write(args.outdir)
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1:]))
