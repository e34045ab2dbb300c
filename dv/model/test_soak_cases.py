"""Self-tests of the random soak cases: event placement and register sets."""

import pytest

import asw_model as model
import cases_soak
import gen_case

SEEDS = range(1, 9)


def built(seed):
    name = f"soak_mix_s{seed}"
    case = gen_case.Case(name, gen_case.case_params(name))
    case.build()
    return case


def test_seeded_name():
    assert gen_case.case_params("soak_mix_s17")["seed"] == 17
    assert gen_case.case_params("iso_chain_s3") is None
    assert gen_case.case_params("soak_mix") is not None


@pytest.mark.parametrize("seed", SEEDS)
def test_events_leave_the_eyes_alone(seed):
    planner = built(seed).soak_planner
    for time, kind, *_ in planner.events:
        length = cases_soak.RESET_SLOT if kind == "reset" else 20
        for eye in planner.eye_times:
            assert not time - 40 <= eye <= time + length + cases_soak.EYE_GUARD, (time, kind, eye)


@pytest.mark.parametrize("seed", SEEDS)
def test_commits_spaced_and_never_blocking_a_deadline_context(seed):
    case = built(seed)
    planner = case.soak_planner
    last = {}
    for time, kind, ctx, argument in sorted(planner.events, key=lambda event: event[0]):
        if kind == "reset":
            last.pop(ctx, None)
        if kind in ("commit", "weight"):
            if ctx in last:
                assert time - last[ctx] >= cases_soak.COMMIT_SPACING
            last[ctx] = time
        if kind == "commit" or (kind == "reset" and argument is not None):
            registers = argument[0] if kind == "commit" else argument
            normal = planner.states[ctx].normal
            if registers.klass & 1:
                assert registers == cases_soak.Registers(1, normal.quota, normal.rate, normal.depth)
                assert normal.klass == 0


@pytest.mark.parametrize("seed", SEEDS)
def test_every_throttle_released(seed):
    planner = built(seed).soak_planner
    assert all(state.mode in ("normal", "deadline") for state in planner.states.values())
    assert any(kind == "abort" for _, kind, *_ in planner.events)


@pytest.mark.parametrize("seed", SEEDS)
def test_stop_polls_end_at_the_stop_bound(seed):
    case = built(seed)
    planner = case.soak_planner
    bounds = cases_soak.stop_bounds(case, case.flow_contexts)
    polls = iter(line for line in case.program.lines if line.startswith("poll") and line.split()[2:4] == ["3", "3"])
    aborts = {}
    for time, kind, ctx, _ in sorted(planner.events, key=lambda event: event[0]):
        if kind == "abort":
            aborts[ctx] = time
        elif kind == "reset":
            limit = int(next(polls).split()[4])
            left = aborts.pop(ctx) + bounds[ctx] - time
            assert limit == min(cases_soak.STOP_POLL, max(cases_soak.STOP_POLL_LEAST, left + cases_soak.STOP_POLL_LEAST))


def test_stop_bounds_follow_the_units():
    case = built(2)
    bounds = cases_soak.stop_bounds(case, case.flow_contexts)
    roles = {context.ctx: context.role for context in case.flow_contexts}
    warp = [bounds[ctx] for ctx, role in roles.items() if role == "warp"]
    chain = [bounds[ctx] for ctx, role in roles.items() if role not in ("warp", "eye")]
    assert warp and chain and max(warp) < min(chain)
