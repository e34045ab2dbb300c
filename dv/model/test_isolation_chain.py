"""Self-tests of the isolation chain cases: eye deadlines and best-effort repeats."""

import json

import pytest

import asw_model as model
import asw_scatter_model as scatter
import cases_flow
import cases_isolation_chain
import gen_case


def built(name):
    case = gen_case.Case(name, json.loads((gen_case.CASE_DIR / f"{name}.json").read_text()))
    case.build()
    return case


@pytest.mark.parametrize("name", ["iso_chain", "iso_chain_long"])
def test_eye_deadlines_within_frame(name):
    case = built(name)
    eyes = [c for c in case.flow_contexts if c.role == "eye"]
    others = [c for c in case.flow_contexts if c.role != "eye"]
    plan = cases_isolation_chain.eye_schedule(case, eyes, others)

    # Frame 0 has both pyramids, later frames the newest one only
    for index, eye in enumerate(eyes):
        frames = [eye.jobs[:5]] + [eye.jobs[first:first + 4] for first in range(5, len(eye.jobs), 4)]
        for jobs in frames:
            start = jobs[-1].deadline - plan["warp"] - index * plan["strip"]
            deadlines = [job.deadline - start for job in jobs]
            assert deadlines == sorted(deadlines) and deadlines[0] > 0
            warp = jobs[-1]
            last_strip = deadlines[-1] + (warp.strips - 1) * warp.strip_interval
            assert last_strip < plan["check"]
            assert warp.strip_interval == plan["interval"]


@pytest.mark.parametrize("name", ["iso_chain", "iso_chain_long"])
def test_best_effort_repeats_rewrite_same_surfaces(name):
    case = built(name)
    for context in case.flow_contexts:
        if context.role == "eye":
            continue
        # The older frame's pyramid runs once, and every later job repeats one of the next four
        first = {type(job): job.words()[2:] for job in context.jobs[1:5]}
        fences = 1
        for job in context.jobs[1:]:
            if context.spill_base is not None and job is context.jobs[-1]:
                assert job.out_base == context.spill_base
                continue
            assert job.words()[2:] == first[type(job)]
            # Every wait names a fence that an earlier descriptor of the ring signals
            assert not job.wait or job.wait_value <= fences
            fences += job.signal


def test_fault_window_ends_half_way():
    case = built("iso_chain")
    context = next(c for c in case.flow_contexts if c.role == "fault")
    warp = context.jobs[-1]
    assert isinstance(warp, model.WarpJob) and isinstance(context.jobs[2], cases_flow.FlowJob)
    assert context.spill_limit + 1 - context.spill_base == warp.height // 2 * warp.out_pitch


@pytest.mark.parametrize("name", ["iso_chain", "iso_chain_long"])
def test_best_effort_chains_wait_for_own_producer(name):
    case = built(name)
    producers = {cases_flow.FlowJob: cases_flow.PyramidJob, scatter.ScatterJob: cases_flow.FlowJob,
                 model.WarpJob: scatter.ScatterJob}
    for context in case.flow_contexts:
        if context.role in ("eye", "fault"):
            continue
        assert all(job.signal for job in context.jobs)
        for index, job in enumerate(context.jobs):
            if job.wait:
                assert job.wait_value <= index
                assert isinstance(context.jobs[job.wait_value - 1], producers[type(job)])


def test_long_rings_queue_every_unit():
    case = built("iso_chain_long")
    for context in case.flow_contexts:
        if context.role in ("eye", "fault"):
            continue
        group = 3 + context.warps
        first = 4 + context.warps + 3 * group
        # Past the ramp, every group of the ring holds one job of each unit
        for start in range(first, len(context.jobs) - 4 * group, group):
            kinds = {type(job) for job in context.jobs[start:start + group]}
            assert len(kinds) == 4, (context.ctx, start)


@pytest.mark.parametrize("name", ["iso_flow_long", "iso_flow_bucket_long"])
def test_flow_contexts_queue_independent_flows(name):
    case = built(name)
    for context in case.flow_contexts:
        if context.role != "flow":
            continue
        kinds = [type(job) for job in context.jobs]
        assert kinds[:2] == [cases_flow.PyramidJob] * 2 and set(kinds[2:]) == {cases_flow.FlowJob}
        # Every flow waits for the two pyramids only, and rewrites the same output
        assert all(job.wait and job.wait_value == 2 for job in context.jobs[2:])
        assert len({tuple(job.words()) for job in context.jobs[2:]}) == 1


def test_maxmin_shares_of_the_chapter_example():
    weights = {2: 1, 3: 1, 4: 2, 5: 2, 6: 4, 7: 4}
    shares = cases_isolation_chain.maxmin_shares(9.0, weights, {3: 0.30, 7: 1.20})
    assert shares[3] == 0.30 and shares[7] == 1.20
    assert abs(shares[2] - 7.5 / 9) < 1e-9 and abs(shares[6] - 4 * 7.5 / 9) < 1e-9
    # A limit above the share that the others leave does not hold its context
    shares = cases_isolation_chain.maxmin_shares(9.0, weights, {3: 0.80, 7: 1.20})
    assert shares[7] == 1.20 and abs(shares[3] - 0.78) < 1e-9



def test_weights_case_checks_the_maxmin_share_with_the_flow_limits():
    case = gen_case.Case("iso_weights_long", gen_case.case_params("iso_weights_long"))
    case.build()
    limits = case.params["measure"]["unit_limits"]
    line = next(line for line in case.program.lines if line.startswith("bytes_maxmin"))
    assert line == ("bytes_maxmin 10 2 1 0 3 1 {} 4 2 0 5 2 0 6 4 0 7 4 {}".format(limits["3"], limits["7"]))


def test_stream_depth_eyes_windows_and_waits():
    case = built("iso_stream_depth")
    eyes = [c for c in case.scatter_list if c.role == "eye"]
    assert len(eyes) == 2 and {eye.depth_fmt for eye in eyes} == {0, 1}

    def covered(base: int, span: int, read: bool, write: bool) -> bool:
        return any(window.base <= base and base + span - 1 <= window.limit
                   and (window.read or not read) and (window.write or not write) for window in eye.windows())

    for eye in eyes:
        code_span = len(eye.code_canary) * 4
        assert covered(eye.surface_base, len(eye.surface_words) * 4, True, False)
        assert covered(eye.code_base, code_span, True, True)

        # Each frame is a depth job, a parallax scatter that waits for it and a warp that waits for the scatter
        for first in range(0, len(eye.descriptors), eye.frame_jobs):
            depth_job, scatter_job, warp = eye.descriptors[first:first + 3]
            assert depth_job.dst_base == scatter_job.depth_base == eye.code_base
            assert scatter_job.parallax is not None and scatter_job.wait_value == first + 1
            assert warp.wait and warp.wait_value == first + 2
            assert depth_job.deadline < scatter_job.deadline < warp.deadline
