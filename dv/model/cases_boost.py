"""Boosts of a blocked best-effort context's leftovers, against the bytes that the scheduling
chapter lets them move past the context's bucket and quotas."""

from __future__ import annotations

import asw_model as model
import cases_flow_order

HOLDER, WAITER = 1, 2

# Bursts of the leftovers of a released segment on each unit, and of a boosted stream strip
LEFTOVER_BURSTS = {"pyramid": 32, "flow": 211, "scatter": 93, "warp": 132, "depth": 273}
STREAM_STRIP_BURSTS = 780
BURST_BYTES = 256
# Read stream that shows each unit's first access
READ_STREAM = {"warp": 1, "pyramid": 4, "flow": 5}
ANCHOR_LIMIT = 3_000
STALL_CYCLES = 1_100


def excess_bound(unit: str) -> int:
    """Bytes that one boost of a blocked context's leftovers may move past its bucket and quotas."""
    return LEFTOVER_BURSTS[unit] * BURST_BYTES


def scenario_boost_excess(case):
    """The holder's bucket drops to rate and depth 0, or its write quota to 0 where the case says
    so, while its unit holds as much of its work as
    the case's timing leaves there, a second best-effort context then waits for the unit, the
    holder is given up and its leftovers are boosted while its give-up lasts and while the
    waiter runs. The quota checker measures the bytes of each boost past the holder's bucket
    and quotas and fails past the bound; the holder's bucket is switched off at the end and
    every output must equal the model."""
    params = case.params
    unit = params["unit"]
    stream = READ_STREAM[unit]
    hold = params["hold"]
    if params.get("block", "bucket") == "bucket":
        block, release = ["bucket", HOLDER, 1, 0, 0], ["bucket", HOLDER, 0, 0, 0]
    else:
        block, release = ["quota", HOLDER, 16, 0], ["quota", HOLDER, 16, 8]
    case.params["flow_contexts"] = [
        {"ctx": HOLDER, "weight": 1, "jobs": params["holder"]},
        {"ctx": WAITER, "weight": 1, "jobs": params["waiter"]},
    ]
    case.params["steps"] = [
        ["doorbell", HOLDER, len(params["holder"])],
        ["latency_start"],
        ["first_access", f"context{HOLDER}_{unit}_read", HOLDER, "rd", stream, ANCHOR_LIMIT],
        ["wait", hold],
        block,
        ["commit_wait", HOLDER],
        ["wait", STALL_CYCLES],
        ["doorbell", WAITER, len(params["waiter"])],
        ["latency_start"],
        ["give_up_bound", f"context{WAITER}_first_{unit}_read", WAITER, "rd", stream, unit, 1],
        ["fence", WAITER, len(params["waiter"])],
        release,
    ]
    case.program.comment(f"leftovers of context {HOLDER} on the {unit} unit may move {excess_bound(unit)} bytes "
                         f"past its bucket in one boost, checked by the quota checker")
    cases_flow_order.scenario_flow_order(case)


SCENARIOS = {"boost_excess": scenario_boost_excess}
