"""Warp rate cases under conditions that the throughput target leaves open."""

from __future__ import annotations

import asw_model as model
import cases_depth
import cases_flow


class RateContext(cases_depth.DepthContext):
    """A depth-steps context whose vector field can be a band of a field made for a larger frame,
    so that a band of an eye sees the neighbour steps of the eye's own field."""

    def place_field(self, spec: dict, width: int, height: int):
        if "made_for" not in spec:
            return super().place_field(spec, width, height)
        import gen_case

        full_width, full_height = spec["made_for"]
        first_row = spec.get("first_row", 0)
        assert first_row % 8 == 0 and width <= full_width and first_row + height <= full_height
        words, _ = gen_case.make_field(spec, self.rng, full_width, full_height)
        field = words[first_row // 8:first_row // 8 + -(-height // 8), :-(-width // 8)]
        pitch = model.field_pitch(width)
        placed = model.field_words(field, pitch)
        base = self.layout.take(len(placed) * 4)
        self.initial.append((base, placed))
        return field, base, pitch


def scenario_rate_steps(case):
    """The flow steps over rate contexts, with RVALID gaps when the case's memory asks for them."""
    case.flow_contexts = [RateContext(case, spec) for spec in case.params["flow_contexts"]]
    cases_flow.scenario_flow_steps(case)
    gaps = case.params.get("memory", {}).get("rvalid_gaps", 0)
    if gaps:
        case.config_extra.append(f"rvalid_gaps {gaps}")


def step_rate_fence(case, contexts, signalled, ctx, value, label, pixels):
    """Prints the PERF line once the context's fence reaches value. The case's budget only bounds
    the wait, so there is no rate check."""
    budget = sum(context.budget() for context in contexts.values())
    case.program.comment(f"rate of context {ctx} up to fence {value}, no limit")
    model.program_wait_fence(case.program, ctx, value, budget)
    case.program.perf_stop(label, pixels)


def step_rate_idle(case, contexts, signalled, label, pixels):
    """Prints the PERF line once the block is idle. A job that signals no fence and ends before
    the others therefore shows their end."""
    budget = sum(context.budget() for context in contexts.values())
    case.program.comment("time until the block is idle, no limit")
    model.program_wait_idle(case.program, budget)
    case.program.perf_stop(label, pixels)


cases_flow.STEPS["rate_fence"] = step_rate_fence
cases_flow.STEPS["rate_idle"] = step_rate_idle

SCENARIOS = {"rate_steps": scenario_rate_steps}
