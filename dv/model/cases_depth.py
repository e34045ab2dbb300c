"""Depth jobs, scatter jobs with parallax and their warps for the top-level cases."""

from __future__ import annotations

import dataclasses

import numpy as np

import asw_depth_model as depth
import asw_flow_model as flow
import asw_model as model
import asw_scatter_model as scatter
import cases_flow
from asw_model import ctx_reg

JOB_DEPTH = 5
CTX_PARALLAX_SATURATED = 0xC4
CTX_PARALLAX_NEAR = 0xC8
PROJECTIONS = ("reversed_infinite", "reversed_far", "forward_far", "forward_infinite")

# Every D32F value that the cleaning table treats apart, with the table's row for each
SPECIALS = {
    "quiet NaN": 0x7FC0_0000, "signalling NaN": 0x7F80_0001, "negative NaN": 0xFFC0_0001,
    "+infinity": 0x7F80_0000, "-infinity": 0xFF80_0000,
    "-0.0": 0x8000_0000, "-1.0": 0xBF80_0000, "negative denormal": 0x8000_0001, "largest negative": 0xFF7F_FFFF,
    "+0.0": 0x0000_0000, "smallest denormal": 0x0000_0001, "largest denormal": 0x007F_FFFF,
    "above 1.0": 0x3F80_0001, "largest float": 0x7F7F_FFFF, "2.0": 0x4000_0000,
    "1.0": 0x3F80_0000, "smallest normal": 0x0080_0000, "2^-25": 0x3300_0000,
}


# Descriptor


@dataclasses.dataclass
class DepthJob(cases_flow.Common):
    width: int = 0
    height: int = 0
    fmt: int = depth.D16
    reversed_z: bool = False
    src_base: int = 0
    src_pitch: int = 0
    dst_base: int = 0
    dst_pitch: int = 0
    proj_a: int = 0
    proj_b: int = 0
    proj_negative: bool = False

    def words(self) -> list[int]:
        words = self.header(JOB_DEPTH)
        words[8] = self.width | (self.height << 16)
        words[9] = self.fmt | (self.reversed_z << 1)
        words[10], words[11] = self.src_base & 0xFFFF_FFFF, self.src_base >> 32
        words[12] = self.src_pitch
        words[13], words[14] = self.dst_base & 0xFFFF_FFFF, self.dst_base >> 32
        words[15] = self.dst_pitch
        words[16] = self.proj_a & 0xFFFF_FFFF
        words[17] = self.proj_b & 0xFFFF_FFFF
        words[18] = int(self.proj_negative)
        return words

    def segments(self) -> int:
        return -(-self.height // 8)


# Depth scenes


def projection_of(spec: dict) -> depth.Projection:
    spec = spec or {}
    if "a" in spec:
        return depth.Projection("explicit", spec["reversed"], spec["a"], spec["b"], spec["negative"])
    options = depth.projections(spec.get("near", 100.0), spec.get("far", 60_000.0))
    return options[PROJECTIONS.index(spec.get("kind", "reversed_infinite"))]


def scene_depths(scene: dict, rng: np.random.Generator, width: int, height: int) -> np.ndarray:
    """Depth of every pixel in mm, infinity for the far value."""
    kind = scene.get("kind", "random")
    rows, columns = -(-height // 8), -(-width // 8)
    if kind == "random":
        low, high = scene.get("range", [250.0, 50_000.0])
        blocks = np.exp(rng.uniform(np.log(low), np.log(high), (rows, columns)))
        spread = 1 + scene.get("spread", 0.2) * rng.random((rows * 8, columns * 8))
        pixels = np.repeat(np.repeat(blocks, 8, 0), 8, 1) * spread
        return pixels[:height, :width]
    if kind == "sky":
        return np.full((height, width), np.inf)
    if kind == "regions":
        background = scene.get("z", "far")
        pixels = np.full((height, width), np.inf if background == "far" else float(background))
        for left, top, right, bottom, z in scene.get("rects", []):
            pixels[top:bottom, left:right] = np.inf if z == "far" else float(z)
        if scene.get("spread"):
            pixels = pixels * (1 + scene["spread"] * rng.random((height, width)))
        return pixels
    raise ValueError(f"unknown depth scene {kind}")


def scene_samples(scene: dict, rng: np.random.Generator, width: int, height: int, fmt: int,
                  projection: depth.Projection) -> np.ndarray:
    """Samples of the whole tiled surface; those outside the frame are junk that would win if read."""
    pixels = scene_depths(scene, rng, width, height)
    with np.errstate(divide="ignore"):
        values = projection.fraction_of(pixels)
    samples, _ = depth.store(values, fmt)

    if scene.get("specials"):
        assert fmt == depth.D32F
        samples = samples.copy()
        specials = np.array(list(SPECIALS.values()), dtype=np.int64)
        # A share of single samples, and whole blocks of one special value, one of each in turn
        scatter_mask = rng.random(samples.shape) < scene["specials"]
        samples[scatter_mask] = rng.choice(specials, int(scatter_mask.sum()))
        rows, columns = -(-height // 8), -(-width // 8)
        for index, value in enumerate(specials):
            block = index * 3 % (rows * columns)
            by, bx = divmod(block, columns)
            samples[8 * by:8 * by + 8, 8 * bx:8 * bx + 8] = value
        # The last block mixes every special value with ordinary samples
        if rows * columns > len(specials):
            by, bx = divmod(rows * columns - 1, columns)
            tile = samples[8 * by:8 * by + 8, 8 * bx:8 * bx + 8].reshape(-1)
            tile[:len(specials)] = specials
            tile[len(specials):] = depth.store(projection.fraction_of(np.array([1000.0])), fmt)[0][0]
            samples[8 * by:8 * by + 8, 8 * bx:8 * bx + 8] = tile.reshape(8, 8)

    # The padded surface, with junk outside the frame
    rows, columns = -(-height // 8), -(-width // 8)
    if fmt == depth.D16:
        junk = rng.choice([0, 0xFFFF, int(rng.integers(0, 0x10000))], (rows * 8, columns * 8))
    else:
        junk = rng.choice([0, depth.FLOAT_ONE, 0x7FC0_0000, 0x8000_0000, 0x3300_0000],
                          (rows * 8, columns * 8))
    surface = junk.astype(np.int64)
    surface[:height, :width] = samples[:height, :width]
    return surface


# Fields and colour


def motion_field(spec: dict, rng: np.random.Generator, width: int, height: int) -> np.ndarray:
    import gen_case

    rows, columns = -(-height // 8), -(-width // 8)
    if spec.get("kind") == "expand":
        # Every block moves away from the frame centre by (k - 1) times its distance
        factor = spec["factor"]
        by, bx = np.meshgrid(np.arange(rows), np.arange(columns), indexing="ij")
        vx = np.round((factor - 1) * (128 * bx + 64 - 8 * width)).astype(np.int64)
        vy = np.round((factor - 1) * (128 * by + 64 - 8 * height)).astype(np.int64)
        return model.pack_field(np.clip(vx, -2047, 2047), np.clip(vy, -2047, 2047), rng.integers(0, 256, (rows, columns)))
    words, _ = gen_case.make_field(spec, rng, width, height)
    return words


def colour_frame(scene: dict, rng: np.random.Generator, width: int, height: int, fmt: int,
                 rects: list | None) -> np.ndarray:
    frame = flow.texture_frame(flow.random_texture(rng), width, height, fmt=fmt)
    if scene.get("kind") == "planes":
        # A second texture on each near rectangle, so the parallax edges show in the output
        near = flow.texture_frame(flow.random_texture(rng, contrast=0.35), width, height, fmt=fmt)
        for left, top, right, bottom, *_ in rects or []:
            frame[top:bottom, left:right] = near[top:bottom, left:right]
    return frame


# Contexts


class DepthContext(cases_flow.FlowContext):
    """A flow-steps context that also takes depth jobs, scatter jobs from a field of the case's own
    or with parallax ("splat"), and warp jobs that read a colour scene of their own."""

    def __init__(self, case, params: dict):
        self.codes: dict[int, tuple[np.ndarray, int, int]] = {}
        self.parallax_results: list[scatter.ParallaxResult] = []
        super().__init__(case, params)

    # Inputs

    def place_inputs(self, spec: dict) -> dict:
        kind = spec["kind"]
        if kind == "depth":
            width, height = spec["frame"]
            fmt = depth.FORMAT_NAMES[spec.get("format", "d16")]
            projection = projection_of(spec.get("projection"))
            samples = scene_samples(spec.get("scene", {}), self.rng, width, height, fmt, projection)
            pitch = depth.surface_pitch(width, fmt, 256 * spec.get("pitch_pad", 0))
            words = depth.surface_words(samples, fmt, pitch)
            base = self.layout.take(len(words) * 4)
            self.initial.append((base, words))
            return {"samples": samples, "fmt": fmt, "projection": projection, "src_base": base, "src_pitch": pitch}
        if kind == "splat":
            width, height = self.splat_frame(spec)
            inputs = {}
            if "field" in spec:
                field, base, pitch = self.place_field(spec["field"], width, height)
                inputs.update(field=field, src_base=base, src_pitch=pitch)
            if "codes" in spec:
                # A block depth surface that software supplies, made from a depth scene by the model
                supplied = spec["codes"]
                fmt = depth.FORMAT_NAMES[supplied.get("format", "d32f")]
                projection = projection_of(supplied.get("projection"))
                samples = scene_samples(supplied.get("scene", {}), self.rng, width, height, fmt, projection)
                codes = depth.depth_codes(samples, width, height, fmt, projection)
                pitch = depth.code_pitch(width)
                span = depth.code_span(width, height, pitch)
                base = self.layout.take(span)
                self.initial.append((base, depth.code_words(codes, pitch, np.zeros(span // 4, dtype=np.uint32))))
                inputs.update(codes=(codes, base, pitch))
            return inputs
        if kind == "warp" and "scene" in spec:
            width, height = spec["frame"]
            fmt = model.FORMAT_NAMES[spec.get("format", "rgba8")]
            rects = None
            if "rects_of" in spec:
                rects = self.params["jobs"][spec["rects_of"]]["scene"]["rects"]
            frame = colour_frame(spec["scene"], self.rng, width, height, fmt, rects)
            pitch = model.tiled_pitch(width)
            words = model.tiled_words(frame, pitch, self.rng)
            base = self.layout.take(len(words) * 4)
            self.initial.append((base, words))
            inputs = {"fmt": fmt, "frame": frame, "src_base": base, "src_pitch": pitch}
            if "vectors" in spec:
                # A vector field of the case's own instead of a scattered one
                field, base, pitch = self.place_field(spec["vectors"], width, height)
                inputs.update(field=field, field_base=base, field_pitch=pitch)
            return inputs
        if kind == "depth":
            return {}
        return super().place_inputs(spec)

    def place_field(self, spec: dict, width: int, height: int):
        """A motion field in the inputs: its words, base and pitch."""
        field = motion_field(spec, self.rng, width, height)
        pitch = model.field_pitch(width)
        words = model.field_words(field, pitch)
        base = self.layout.take(len(words) * 4)
        self.initial.append((base, words))
        return field, base, pitch

    def splat_frame(self, spec: dict) -> tuple[int, int]:
        if "depth" in spec:
            return tuple(self.params["jobs"][spec["depth"]]["frame"])
        return tuple(spec["frame"])

    # Outputs and descriptors

    def place_job(self, spec: dict, inputs: dict):
        kind = spec["kind"]
        if kind not in ("depth", "splat") and not (kind == "warp" and "scene" in spec):
            return super().place_job(spec, inputs)
        common = {key: spec[key] for key in ("wait", "wait_value", "signal", "irq") if key in spec}
        common["deadline"] = cases_flow.FAR_DEADLINE + spec.get("deadline", 0)
        if spec.get("late"):
            common["deadline"] = 0
        if kind == "depth":
            return self.place_depth(spec, inputs, common)
        if kind == "splat":
            return self.place_splat(spec, inputs, common)
        if "vectors" in spec:
            return self.place_vector_warp(spec, inputs, common)
        spec = dict(spec, colour_of=len(self.jobs))
        return self.place_warp(spec, common)

    def place_vector_warp(self, spec: dict, inputs: dict, common: dict) -> model.WarpJob:
        import gen_case

        height, width = inputs["frame"].shape
        self.homography = gen_case.make_pose(self.params["pose"], self.rng, width, height)
        strip_rows = spec.get("strip_rows", 16)
        pitch = model.linear_pitch(width)
        span = model.linear_span(width, height, pitch)
        base = self.layout.take(span)
        self.initial.append((base, self.canary(span)))
        pixels = model.warp_frame(inputs["frame"], inputs["fmt"], inputs["field"], self.homography, strip_rows)
        self.expect_rows(base, pitch, pixels)
        self.strip_check = f"strip_check {self.ctx} {base:x} {pitch:x} {width:x} {height:x} {strip_rows:x}"
        return model.WarpJob(width=width, height=height, fmt=inputs["fmt"], strip_rows=strip_rows,
                             src_base=inputs["src_base"], src_pitch=inputs["src_pitch"],
                             field_base=inputs["field_base"], field_pitch=inputs["field_pitch"], out_base=base,
                             out_pitch=pitch, strip_interval=cases_flow.FAR_INTERVAL, **common)

    def canary(self, span: int) -> np.ndarray:
        return (cases_flow.OUTPUT_CANARY | (self.ctx << 20) | np.arange(span // 4, dtype=np.uint32)).astype(np.uint32)

    def place_depth(self, spec: dict, inputs: dict, common: dict) -> DepthJob:
        width, height = spec["frame"]
        projection = inputs["projection"]
        pitch = depth.code_pitch(width, 256 * spec.get("out_pad", 0))
        span = depth.code_span(width, height, pitch)
        base = self.layout.take(span)
        canary = self.canary(span)
        self.initial.append((base, canary))
        job = DepthJob(width=width, height=height, fmt=inputs["fmt"], reversed_z=projection.reversed_z,
                       src_base=inputs["src_base"], src_pitch=inputs["src_pitch"], dst_base=base, dst_pitch=pitch,
                       proj_a=projection.a, proj_b=projection.b, proj_negative=projection.negative, **common)
        codes = depth.depth_codes(inputs["samples"], width, height, inputs["fmt"], projection)
        self.check_codes(spec, codes)
        self.expected.append((base, depth.code_words(codes, pitch, canary), None))
        self.codes[len(self.jobs)] = (codes, base, pitch)
        return job

    def check_codes(self, spec: dict, codes: np.ndarray):
        """What a depth case claims about its own codes."""
        for claim in spec.get("check", []):
            if claim == "far_blocks":
                assert np.any(codes == depth.CODE_FAR) and np.any(codes != depth.CODE_FAR)
            elif claim == "all_far":
                assert np.all(codes == depth.CODE_FAR)
            else:
                raise ValueError(f"unknown depth claim {claim}")

    def place_splat(self, spec: dict, inputs: dict, common: dict) -> scatter.ScatterJob:
        width, height = self.splat_frame(spec)
        rows, columns = -(-height // 8), -(-width // 8)
        codes = None
        depth_base = depth_pitch = 0
        if "depth" in spec:
            codes, depth_base, depth_pitch = self.codes[spec["depth"]]
        elif "codes" in inputs:
            codes, depth_base, depth_pitch = inputs["codes"]
        field = inputs.get("field")
        parallax = None
        if "parallax" in spec:
            settings = spec["parallax"]
            tx, ty, tz = settings["t"]
            cx, cy = settings.get("c", [width / 2, height / 2])
            parallax = scatter.Parallax(tx=round(16 * tx), ty=round(16 * ty), tz=round(16 * tz),
                                        focal=round(16 * settings["f"]), cx=round(16 * cx), cy=round(16 * cy),
                                        motion=field is not None)
            words, result = scatter.scatter_parallax(field, spec.get("phase", 0), codes, parallax)
            self.parallax_results.append(result)
            self.check_splat(spec, words, codes, result)
        else:
            words = scatter.scatter(field, spec.get("phase", 0), codes)
            self.check_splat(spec, words, codes, None, field)

        pitch = model.field_pitch(width)
        span = scatter.field_span(columns, rows, pitch)
        base = self.layout.take(span)
        self.initial.append((base, self.canary(span)))
        self.expect_rows(base, pitch, words)
        self.fields[len(self.jobs)] = words
        # A job without motion reads no source field, so its base points outside every window
        src_base = inputs.get("src_base", 0)
        src_pitch = inputs.get("src_pitch", model.field_pitch(width))
        job = scatter.ScatterJob(columns=columns, rows=rows, phase=spec.get("phase", 0), src_base=src_base,
                                 src_pitch=src_pitch, dst_base=base, dst_pitch=pitch, depth_base=depth_base,
                                 depth_pitch=depth_pitch, depth_enable=codes is not None, parallax=parallax, **common)
        return job

    def check_splat(self, spec: dict, words: np.ndarray, codes, result, field=None):
        """What a scatter case claims about its own output, so that a change of its inputs cannot
        quietly remove what the case is for."""
        flags = words >> 24
        for claim in spec.get("check", []):
            if claim == "no_empty":
                assert not np.any(flags == 0x80), "an entry stays empty"
            elif claim == "rows_closed":
                # Some destination row is empty after its row fill, so the fill between rows closes it
                phase = spec.get("phase", 0)
                if result is not None:
                    grid = scatter.place(result.sx, result.sy, codes, ~result.near)
                else:
                    grid = scatter.splat(field, phase, codes)
                row_flags = scatter.row_fill(grid, codes is not None)[3]
                assert np.any(np.all(row_flags == scatter.FLAG_EMPTY, axis=1)), "no row is left to the fill between rows"
            elif claim == "holes_filled":
                assert np.any(flags == 0x40), "no entry is filled"
            elif claim == "saturated":
                assert result.saturated_count > 0
            elif claim == "near":
                assert result.near_count > 0
            elif claim == "still":
                assert np.all(words == 0), "a block moves"
            elif claim == "moves":
                assert np.any(words & 0xFF_FFFF), "no block moves"
            else:
                raise ValueError(f"unknown scatter claim {claim}")

    # Counts and budget

    def parallax_counts(self) -> tuple[int, int]:
        return (sum(result.saturated_count for result in self.parallax_results),
                sum(result.near_count for result in self.parallax_results))

    def budget(self) -> int:
        total = 0
        others = []
        for job in self.jobs:
            if isinstance(job, DepthJob):
                total += depth_cycles(job)
            elif isinstance(job, scatter.ScatterJob) and job.parallax is not None:
                total += scatter.scatter_cycles(job.columns, job.rows)
            else:
                others.append(job)
        saved = self.jobs
        self.jobs = others
        total += super().budget()
        self.jobs = saved
        return total


def depth_cycles(job: DepthJob, latency: int = 200) -> int:
    """Generous cycles of one depth job: its bytes at 4 a clock and a few latencies a block row."""
    rows = -(-job.height // 8)
    tiles = -(-job.width // 8)
    return 20_000 + rows * (tiles * depth.TILE_BYTES[job.fmt] // 4 + 4 * latency)


# Scenario


def scenario_depth_steps(case):
    """The flow steps over depth contexts, then the parallax counts of every context that ran whole."""
    case.flow_contexts = [DepthContext(case, spec) for spec in case.params["flow_contexts"]]
    cases_flow.scenario_flow_steps(case)
    stopped = {step[1] for step in case.params.get("steps", []) if step[0] == "abort"}
    if any(step[0] == "block_reset" for step in case.params.get("steps", [])):
        stopped = {context.ctx for context in case.flow_contexts}
    program = case.program
    for context in case.flow_contexts:
        if context.ctx in stopped or "fault" in context.params or not context.parallax_results:
            continue
        saturated, near = context.parallax_counts()
        program.comment(f"context {context.ctx}: {saturated} saturated and {near} near blocks")
        program.read(ctx_reg(context.ctx, CTX_PARALLAX_SATURATED), saturated)
        program.read(ctx_reg(context.ctx, CTX_PARALLAX_NEAR), near)
        if context.params.get("reset_counts"):
            program.comment("an abort keeps the counts and a context reset clears them")
            program.write(ctx_reg(context.ctx, model.CTX_CONTROL), model.CONTROL_ENABLE | model.CONTROL_ABORT)
            program.poll(ctx_reg(context.ctx, model.CTX_STATUS), model.STATE_STOPPED, 3, 5_000)
            program.read(ctx_reg(context.ctx, CTX_PARALLAX_SATURATED), saturated)
            program.write(ctx_reg(context.ctx, model.CTX_CONTROL), model.CONTROL_RESET)
            program.read(ctx_reg(context.ctx, model.CTX_STATUS), model.STATE_IDLE, 0x13)
            program.read(ctx_reg(context.ctx, CTX_PARALLAX_SATURATED), 0)
            program.read(ctx_reg(context.ctx, CTX_PARALLAX_NEAR), 0)


def step_perf_fence(case, contexts, signalled, ctx, value, limit, label, pixels):
    """The context's fence must reach value within limit cycles of the last perf_start; the PERF
    line then gives the time."""
    program = case.program
    program.comment(f"the fence of context {ctx} must reach {value} within {limit} cycles")
    model.program_wait_fence(program, ctx, value, limit)
    # A run past the limit has failed above and is waited for here, so the PERF line gives its length
    model.program_wait_fence(program, ctx, value, 3 * limit)
    program.perf_stop(label, pixels, ("max_cycles", limit))


cases_flow.STEPS["perf_fence"] = step_perf_fence

SCENARIOS = {"depth_steps": scenario_depth_steps}
