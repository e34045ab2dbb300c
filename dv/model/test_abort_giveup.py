"""Self-tests of the abort and give-up cases: where the aborts and eye frames fall, and the limits."""

import pytest

import asw_model as model
import cases_abort_giveup as cases
import gen_case

UNITS = list(cases.UNITS)
NAMES = [f"abort_giveup_{unit}_{timing}" for unit in UNITS for timing in cases.TIMINGS]
SWEEP = [f"pyr_giveup_queued_{offset}" for offset in range(16, 65, 8)]


def built(name):
    case = gen_case.Case(name, gen_case.case_params(name))
    case.build()
    return case


def events(case) -> dict:
    found = {}
    for kind, cycle in case.abort_timeline.events:
        found.setdefault(kind, []).append(cycle)
    return found


@pytest.mark.parametrize("name", NAMES)
def test_eye_frames_follow_each_other_on_their_deadlines(name):
    case = built(name)
    timeline = case.abort_timeline
    plan = timeline.plan
    assert len(timeline.frames) == 3 and timeline.checked == 3
    for first, second in zip(timeline.frames, timeline.frames[1:]):
        assert second >= first + plan["check"]
    for doorbell, job in zip(timeline.frames, timeline.eye.jobs):
        assert job.deadline == doorbell + plan["lead"]
        assert job.strip_interval == plan["allowance"]
        assert model.strip_deadline(job.deadline, job.strip_interval, job.strips - 1) == doorbell + plan["last"]


@pytest.mark.parametrize("name", NAMES)
def test_stall_and_first_eye_frame_come_before_the_waiting_context(name):
    found = events(built(name))
    stalled, = found["stalled"]
    doorbell, = found["waiting_doorbell"]
    assert found["eye"][0] == stalled
    # The whole first eye frame and 1,100 stalled cycles lie before the waiting context's doorbell
    assert doorbell >= stalled + cases.eye_plan(200)["check"] + 1_100


@pytest.mark.parametrize("unit", UNITS)
def test_abort_before_lands_before_the_waiting_descriptor_can_arrive(unit):
    case = built(f"abort_giveup_{unit}_before")
    found = events(case)
    abort, = found["abort"]
    doorbell, = found["waiting_doorbell"]
    least_latency = case.params["memory"]["latency"][0]
    # The doorbell's write ends 2 cycles after it starts, and the ABORT follows three shadow writes
    assert abort + 3 * model.APB_CYCLES - doorbell < least_latency


@pytest.mark.parametrize("unit", UNITS)
def test_abort_during_lies_between_before_and_after(unit):
    during = built(f"abort_giveup_{unit}_during")
    offset = during.params["abort_after_doorbell"]
    assert cases.BEFORE_DELAY < offset < cases.waiting_limit(during)
    found = events(during)
    assert found["abort"][0] - found["waiting_doorbell"][0] == model.APB_CYCLES + offset


@pytest.mark.parametrize("unit", UNITS)
def test_abort_in_the_redo_follows_the_waiting_fence(unit):
    case = built(f"abort_giveup_{unit}_redo")
    lines = case.program.lines
    abort = next(index for index, line in enumerate(lines) if line == "write 214 3")
    fence = max(index for index, line in enumerate(lines[:abort]) if line.startswith("poll 324"))
    assert lines[fence] == f"poll 324 {len(case.flow_contexts[2].jobs):x} ffffffff {lines[fence].split()[-1]}"
    assert lines[fence + 2] == f"wait {cases.REDO_DELAY}"


def test_abort_limits_follow_the_stop_bound():
    case = built("abort_giveup_pyramid_after")
    # 4 + the blocking row + 200 + 8 * (32 + 16), and the warp row twice
    slack = cases.POLL_SLACK
    assert cases.abort_limit(case, "pyramid") == 4 + 27_024 + 584 + slack
    assert cases.abort_limit(case, "flow") == 4 + 9_824 + 584 + slack
    assert cases.abort_limit(case, "scatter") == 4 + 6_324 + 584 + slack
    assert cases.abort_limit(case, "warp") == 4 + 2 * 2_424 + 584 + slack
    assert cases.stop_bound("stream", 200) == 4 + 2 * 18_464 + 584
    assert cases.stop_bound("depth", 200) == 4 + 5_824 + 584
    assert cases.waiting_limit(case) == 6_300


@pytest.mark.parametrize("name", NAMES)
def test_stop_checker_gets_the_limit_before_the_abort(name):
    case = built(name)
    lines = case.program.lines
    abort = next(index for index, line in enumerate(lines) if line == "write 214 3")
    limit = next(line for line in lines[:abort] if line.startswith("stop_limit"))
    assert limit == f"stop_limit 1 {cases.abort_limit(case, case.params['unit'])}"


@pytest.mark.parametrize("name", SWEEP)
def test_queued_sweep_waits_past_the_give_up_count(name):
    case = built(name)
    offset = int(name.rsplit("_", 1)[1])
    assert case.params["memory"]["fixed_latency"] == model.GIVE_UP_CYCLES + offset
    assert case.params["stalled"]["quota"][1] == 1
    assert any(line.startswith("quota 1 32 1") for line in case.config_extra)
    # Every level word of both pyramids is expected
    assert all(len(context.expected) for context in case.flow_contexts)
