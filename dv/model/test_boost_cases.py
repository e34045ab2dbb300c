"""Self-tests of the boost cases: their steps and the bounds they are held to."""

import pytest

import cases_boost
import gen_case

NAMES = ["boost_excess_warp_narrow", "boost_excess_flow_wquota0"]


def built(name):
    case = gen_case.Case(name, gen_case.case_params(name))
    case.build()
    return case


def test_bounds_are_the_leftover_rows():
    assert cases_boost.excess_bound("warp") == 33_792
    assert cases_boost.excess_bound("flow") == 54_016
    assert cases_boost.excess_bound("pyramid") == 8_192
    assert cases_boost.STREAM_STRIP_BURSTS * cases_boost.BURST_BYTES == 199_680


@pytest.mark.parametrize("name", NAMES)
def test_holder_blocked_before_the_waiter_and_released_at_the_end(name):
    case = built(name)
    steps = case.params["steps"]
    kinds = [step[0] for step in steps]
    block = "bucket" if case.params.get("block", "bucket") == "bucket" else "quota"
    assert kinds.index("commit_wait") < kinds.index("give_up_bound")
    assert steps[kinds.index("commit_wait") - 1][:2] == [block, cases_boost.HOLDER]
    assert steps[-1][:2] == [block, cases_boost.HOLDER]
    assert all(context.expected for context in case.flow_contexts)
