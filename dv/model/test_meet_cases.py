"""Placement of the register accesses in the meeting cases, and the protocol and miss cases' set-up."""

import json

import pytest

import asw_model as model
import cases_meet
import gen_case

WAIT = model.COMMIT_WAIT_CYCLES


def build(name):
    case = gen_case.Case(name, json.loads((gen_case.CASE_DIR / f"{name}.json").read_text()))
    case.build()
    return case


def timed_lines(program: model.Program):
    """(setup cycle, line) of every command whose cycle is known: from the start up to the first
    command of unknown length, and again after each ``at``."""
    cycle = model.PROGRAM_START_CYCLE
    timed = []
    for line in program.lines:
        words = line.split()
        if not words or words[0] == "#":
            continue
        if words[0] == "at":
            cycle = int(words[1])
            continue
        if words[0] in ("poll", "wait_irq", "end"):
            cycle = None
        if cycle is None:
            continue
        timed.append((cycle, line))
        if words[0] == "wait":
            cycle += int(words[1])
        elif words[0] in ("write", "write_err", "read", "read_err", "write_strb", "report"):
            cycle += model.APB_CYCLES
    return timed


def access(timed, line, occurrence=0):
    """Access cycle of the given occurrence of a write line."""
    cycles = [cycle + 1 for cycle, text in timed if text == line]
    return cycles[occurrence]


def setup(timed, line, occurrence=0):
    return [cycle for cycle, text in timed if text == line][occurrence]


def control(ctx, value):
    return f"write {model.ctx_reg(ctx, model.CTX_CONTROL):x} {value:x}"


def window_hi(ctx):
    return f"write {model.ctx_reg(ctx, model.CTX_WINDOW + 4):x} 0"


def status(ctx, value):
    return f"read {model.ctx_reg(ctx, model.CTX_STATUS):x} {value:x} 10"


def test_timeline_places_writes_by_access_and_reads_by_setup():
    program = model.Program()
    timeline = cases_meet.Timeline(program)
    start = program.cycle + 10
    timeline.read_setup(start + 5, 0x0C, 1, 1)
    timeline.write_access(start + 3, 0x08, 1)
    timeline.emit()
    timed = timed_lines(program)
    assert access(timed, "write 8 1") == start + 3
    assert setup(timed, "read c 1 1") == start + 5
    timeline.write_access(program.cycle, 0x08, 0)
    with pytest.raises(AssertionError):
        timeline.emit()


def test_commit_meetings_fall_on_their_cycles():
    case = build("meet_commit")
    roles = {context.params["role"]: context.ctx for context in case.contexts}
    one, two, three = case.params["quiet_contexts"]
    timed = timed_lines(case.program)
    commit = model.CONTROL_COMMIT
    commit_on = commit | model.CONTROL_ENABLE

    first = access(timed, control(one, commit))
    assert setup(timed, status(one, model.STATUS_COMMIT_PENDING)) == first + WAIT
    assert setup(timed, status(two, 0)) == access(timed, control(two, commit)) + WAIT + 1
    again = access(timed, control(one, commit), 1)
    assert access(timed, control(one, commit), 2) == again + WAIT
    assert access(timed, control(roles["loaded"], commit_on), 1) == access(timed, control(roles["loaded"], commit_on)) + WAIT
    assert access(timed, window_hi(roles["kept"])) == access(timed, control(roles["kept"], commit_on)) + WAIT
    assert access(timed, window_hi(roles["taken"])) == access(timed, control(roles["taken"], commit_on)) + WAIT - 1
    assert access(timed, control(three, commit), 1) < access(timed, control(three, commit)) + WAIT


def test_stop_event_meeting_and_its_bounds():
    case = build("meet_abort")
    before, meet, after, seen = case.params["quiet_contexts"][:4]
    timed = timed_lines(case.program)
    settle = cases_meet.STOP_SETTLE
    stopped = model.EVENT_STOPPED

    def event(ctx, value):
        return f"read {model.ctx_reg(ctx, model.CTX_EVENT):x} {value:x} {stopped:x}"

    def w1c(ctx):
        return f"write {model.ctx_reg(ctx, model.CTX_EVENT):x} {stopped:x}"

    abort = model.CONTROL_ABORT
    assert setup(timed, event(before, 0)) == access(timed, control(before, abort)) + settle - 1
    assert setup(timed, event(seen, stopped)) == access(timed, control(seen, abort)) + settle
    assert access(timed, w1c(meet)) == access(timed, control(meet, abort)) + settle - 1
    assert access(timed, w1c(after)) == access(timed, control(after, abort)) + settle


def test_rlast_regions_cover_the_victims():
    case = build("rlast_protocol_error")
    lines = [line.split() for line in case.config_extra if line.startswith("rlast_region")]
    kinds = {line[3] for line in lines}
    assert kinds == {"early", "missing"}
    for context in case.contexts:
        role = context.params.get("role")
        low, high = cases_meet.surface_range(context)
        covered = any(int(line[1], 16) == low and int(line[2], 16) == high for line in lines)
        assert covered == (role is not None)


def test_miss_case_counts_every_late_row():
    case = build("miss_count_late")
    late = case.scatter_by_role("late")
    reads = [line for line in case.program.lines
             if line.startswith(f"read {model.ctx_reg(late.ctx, model.CTX_MISS_COUNT):x} ")]
    values = [int(line.split()[2], 16) for line in reads]
    assert values == [late.rows, late.rows * 3, late.rows * 3, 0]


def test_saturation_case_presets_before_the_first_doorbell():
    case = build("miss_count_saturate")
    late = case.scatter_by_role("late")
    commands = [line.split() for line in case.program.lines if line and not line.startswith("#")]
    preset = commands.index(["miss_preset", str(late.ctx), f"{cases_meet.SATURATE_PRESET:x}"])
    tail = f"{model.ctx_reg(late.ctx, model.CTX_RING_TAIL):x}"
    doorbells = [index for index, words in enumerate(commands) if words[:2] == ["write", tail]]
    resets = [index for index, words in enumerate(commands)
              if words[:2] == ["write", f"{model.ctx_reg(late.ctx, model.CTX_CONTROL):x}"]
              and int(words[2], 16) & model.CONTROL_RESET]
    assert resets[0] < preset < doorbells[0]
    count = f"{model.ctx_reg(late.ctx, model.CTX_MISS_COUNT):x}"
    values = [int(words[2], 16) for words in commands if words[:2] == ["read", count]]
    assert values == [cases_meet.SATURATE_PRESET] + [0xFFFF_FFFF] * 3 + [0]
    assert cases_meet.SATURATE_PRESET + cases_meet.SATURATE_FIRST == 0xFFFF_FFFF


def test_protocol_event_meeting():
    case = build("meet_abort")
    timed = timed_lines(case.program)
    bit = model.IRQ_AXI_PROTOCOL
    strays = [cycle for cycle, line in timed if line.startswith("stray_b")]
    assert len(strays) == 4
    settle = cases_meet.PROTOCOL_SETTLE
    irq = f"{model.REG_IRQ_STATUS:x}"
    assert setup(timed, f"read {irq} 0 {bit:x}") == strays[0] + settle - 1
    assert setup(timed, f"read {irq} {bit:x} {bit:x}") == strays[1] + settle
    w1c = f"write {irq} {bit:x}"
    meets = [cycle + 1 for cycle, line in timed if line == w1c]
    assert strays[2] + settle - 1 in meets and strays[3] + settle in meets


def test_cfg_load_meetings():
    case = build("meet_cfg_load")
    timed = timed_lines(case.program)
    load = cases_meet.CFG_LOAD_AFTER_DOORBELL
    tail = f"write {model.ctx_reg(0, model.CTX_RING_TAIL):x}"
    commit_on = control(0, model.CONTROL_COMMIT | model.CONTROL_ENABLE)
    doorbell = access(timed, f"{tail} 3")
    assert access(timed, commit_on, 2) == doorbell + load
    h00 = f"write {model.ctx_reg(0, model.CTX_HOMOGRAPHY):x}"
    writes = [cycle + 1 for cycle, line in timed if line.startswith(h00)]
    assert access(timed, f"{tail} 6") + load in writes


def test_quota_at_fetch_sweep():
    """Each held context's doorbell lands at its own COMMIT of quotas of 0 plus the commit wait
    plus an offset, the offsets step by one from -14 over every held context and frame, and
    every one comes before the eyes ring."""
    case = build("fetch_quota_bounce")
    held = [0, 1, 3, 4, 5]
    eyes = [2, 6]
    zeroed = set()
    commits = {}
    offsets = []
    for cycle, line in timed_lines(case.program):
        words = line.split()
        if words[0] != "write":
            continue
        address, data = int(words[1], 16), int(words[2], 16)
        for ctx in held:
            if address == model.ctx_reg(ctx, model.CTX_QUOTA):
                if data == 0:
                    zeroed.add(ctx)
                else:
                    zeroed.discard(ctx)
            elif address == model.ctx_reg(ctx, model.CTX_CONTROL) and data & model.CONTROL_COMMIT:
                if ctx in zeroed:
                    commits[ctx] = cycle
            elif address == model.ctx_reg(ctx, model.CTX_RING_TAIL):
                offsets.append(cycle - commits.pop(ctx) - WAIT)
        if any(address == model.ctx_reg(eye, model.CTX_RING_TAIL) for eye in eyes):
            assert not commits
    assert offsets == list(range(-14, -14 + 4 * len(held)))
