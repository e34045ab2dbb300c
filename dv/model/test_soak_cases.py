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


@pytest.mark.parametrize("seed", [1, 2])
def test_every_best_effort_context_gets_its_stop_limit_before_its_doorbell(seed):
    case = built(seed)
    lines = case.program.lines
    latency = case.worst_latency()
    for context in case.flow_contexts:
        if context.role == "eye":
            continue
        limit = lines.index(f"stop_limit {context.ctx} {cases_soak.stop_limit(context, latency)}")
        assert limit < next(index for index, line in enumerate(lines) if line.startswith("write") and
                            line.split()[1] == f"{model.ctx_reg(context.ctx, model.CTX_RING_TAIL):x}")
