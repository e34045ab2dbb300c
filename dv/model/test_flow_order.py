"""Self-tests of the flow switch cases: order regions, plain warp jobs and the completion bound."""

import json

import numpy as np
import pytest

import asw_flow_model as flow
import asw_model as model
import cases_flow
import cases_flow_order
import gen_case

NAMES = ["flow_raw_switch", "flow_raw_small", "flow_leave_quota0", "flow_leave_bucket0"]


def built(name):
    case = gen_case.Case(name, json.loads((gen_case.CASE_DIR / f"{name}.json").read_text()))
    case.build()
    return case


@pytest.mark.parametrize("name", NAMES)
def test_order_regions_cover_save_and_scratch(name):
    case = built(name)
    regions = [tuple(int(word, 16) for word in line.split()[1:]) for line in case.config_extra
               if line.startswith("order_region")]
    windows = [line.split() for line in case.config_extra if line.startswith("window")]
    checked = [context for context in case.flow_contexts if context.params.get("order_check")]
    assert checked
    for context in checked:
        wanted = [(context.save_base, context.save_base + flow.SAVE_BYTES - 1)]
        for job in context.jobs:
            if isinstance(job, cases_flow.FlowJob):
                wanted.append((job.scratch_base, job.scratch_base + flow.scratch_span(job.width, job.height) - 1))
        for low, high in wanted:
            assert (low, high) in regions
            # Inside a read-write window of the same context
            assert any(int(w[1]) == context.ctx and int(w[3], 16) <= low and high <= int(w[4], 16)
                       and w[5] == "rw" for w in windows)


def test_plain_warp_copies_source():
    case = built("flow_raw_small")
    for context in case.flow_contexts:
        for job, inputs in zip(context.jobs, context.inputs):
            if not isinstance(job, model.WarpJob):
                continue
            rows = {base: words for base, words, _ in context.expected}
            source = inputs["frame"]
            for row in range(job.height):
                assert np.array_equal(rows[job.out_base + row * job.out_pitch], source[row])
            assert job.zero_field and job.field_base == 0


def test_completion_bound_of_the_example():
    case = built("flow_leave_quota0")
    second = next(context for context in case.flow_contexts if context.ctx == 2)
    assert second.flow_rows() == 12
    assert cases_flow_order.completion_bound(case, second) == 85_700
    assert "poll 324 1 ffffffff 85700" in case.program.lines
