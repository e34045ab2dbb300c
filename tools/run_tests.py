#!/usr/bin/env python3
"""Run the testbench list under Poppy or Verilator and report one line per test."""
import argparse
import concurrent.futures
import glob
import hashlib
import os
import re
import shlex
import subprocess
import sys
import time

ROOT = os.getcwd()


def read_list(path):
    tests = []
    with open(path) as handle:
        for line in handle:
            line = line.split("#", 1)[0].strip()
            if not line:
                continue
            words = line.split()
            if words[0] == "unit":
                tests.append({"kind": "unit", "name": words[1], "top": words[2],
                              "files": [w for w in words[3:] if not w.startswith(("+", "gen="))],
                              "plusargs": [w for w in words[3:] if w.startswith("+")],
                              "gen": [w[4:] for w in words[3:] if w.startswith("gen=")]})
            elif words[0] == "case":
                tests.append({"kind": "case", "name": words[1], "variant": words[2]})
            else:
                raise SystemExit(f"{path}: unparsed line: {line}")
            if any(test["name"] == tests[-1]["name"] for test in tests[:-1]):
                raise SystemExit(f"{path}: {tests[-1]['name']} is listed twice")
    return tests


def read_known(path):
    """Known issues, NAME | MESSAGE | REASON a line; MESSAGE is a fixed string or re:REGEX."""
    known = {}
    if os.path.exists(path):
        with open(path) as handle:
            for number, line in enumerate(handle, 1):
                line = line.strip()
                if not line or line.startswith("#"):
                    continue
                fields = [field.strip() for field in line.split(" | ", 2)]
                if len(fields) != 3 or not all(fields) or len(fields[0].split()) != 1:
                    raise SystemExit(f"{path}:{number}: unparsed line: {line}")
                name, message, reason = fields
                if name in known:
                    raise SystemExit(f"{path}:{number}: {name} is listed twice")
                try:
                    pattern = re.compile(message[3:] if message.startswith("re:") else re.escape(message))
                except re.error as error:
                    raise SystemExit(f"{path}:{number}: bad regular expression: {error}")
                known[name] = {"message": message, "pattern": pattern, "reason": reason}
    return known


# Reports of $error, $fatal and failed assertions in either simulator, run-time errors of the
# simulator, the unit testbenches' ERROR lines, missed measurements and the notes of errors
# that a checker counted without showing them
ERROR_LINE = re.compile(r"%Error|%Fatal|^(ERROR|FATAL)\b|^\S+:\d+: error\b|MEASUREMENT MISSED|"
                        r"further errors are counted|more memory mismatches not shown")
# Behind the failed verdict only the testbench's $fatal and the stop that Verilator adds to it
AFTER_VERDICT = re.compile(r"%Fatal|^FATAL\b|%Error: \S+: Verilog \$stop$")
EARLY_STOP = re.compile(r"watchdog|too many errors", re.IGNORECASE)
ERROR_LIMIT = 1000000


def other_errors(lines, status, pattern):
    """Why a listed test's log is not exactly its listed failure, or an empty string."""
    verdicts = [i for i, line in enumerate(lines) if line.startswith(("TEST PASSED: ", "TEST FAILED: "))]
    if len(verdicts) != 1 or not lines[verdicts[0]].startswith("TEST FAILED: "):
        return "no single failed verdict line"
    if status != 1:
        return f"exit {status}"
    verdict = lines[verdicts[0]]
    listed = 0
    for number, line in enumerate(lines):
        if number == verdicts[0]:
            continue
        if number > verdicts[0] and AFTER_VERDICT.search(line) and not EARLY_STOP.search(line):
            continue
        if not ERROR_LINE.search(line):
            continue
        if number > verdicts[0] or not pattern.search(line):
            return "another error: " + line.strip()
        listed += 1
    if not listed:
        return "the listed message is missing"
    if EARLY_STOP.search(verdict):
        return "an early stop: " + verdict.strip()
    count = re.search(r"\((\d+) errors\)", verdict)
    if count and int(count.group(1)) != listed:
        return f"{count.group(1)} errors counted, {listed} of them the listed message"
    return ""


def known_failure(log, pattern):
    """other_errors of a log that run() wrote, with the exit status of its last command."""
    if not os.path.exists(log):
        return "no log " + log
    with open(log, errors="replace") as handle:
        lines = handle.read().splitlines()
    statuses = [line.split()[2] for line in lines if re.fullmatch(r"exit status -?\d+", line)]
    return other_errors(lines, int(statuses[-1]) if statuses else "unknown", pattern)


def file_args(files):
    args = []
    for name in files:
        args += ["-f", name] if name.endswith(".f") else [name]
    return args


TB_FILES = {
    "flow": ["rtl/asw_flow.f", "dv/tb/tb.f"],
    "mv": ["rtl/asw_mv.f", "dv/tb/tb.f"],
}
TB_DEFINES = {"flow": [], "mv": ["+define+ASW_TB_MV"]}
TOPS = {"flow": "asw_flow_top", "mv": "asw_mv_top"}


def netlist_files(variant, netlist_dir):
    """Synthesized top, RAM macro models, ASAP7 cell models and the testbench without its binds."""
    top = TOPS[variant]
    cell_dir = os.path.join(os.environ.get("FLOW_HOME", ""), "platforms/asap7/verilog/stdcell")
    cells = sorted(glob.glob(os.path.join(cell_dir, "asap7sc7p5t_*_RVT_*.v")))
    files = [os.path.join(netlist_dir, top, top + ".v"), os.path.join(cell_dir, "empty.v")]
    missing = [path for path in files if not os.path.exists(path)]
    if not cells:
        missing.append(os.path.join(cell_dir, "asap7sc7p5t_*_RVT_*.v"))
    return files + cells + ["rtl/common/macros/macros.f", "dv/tb/tb_ports.f"], missing


def run(cmd, log, timeout, cwd=ROOT):
    with open(log, "a") as out:
        out.write("$ " + " ".join(shlex.quote(c) for c in cmd) + "\n")
        out.flush()
        try:
            proc = subprocess.run(cmd, stdout=out, stderr=subprocess.STDOUT,
                                  timeout=timeout, cwd=cwd)
            out.write(f"exit status {proc.returncode}\n")
            return proc.returncode
        except subprocess.TimeoutExpired:
            out.write(f"wall-clock time-out after {timeout} s\n")
            return "timeout"


def build_key(test):
    """Unit tests that share a top and file list share one Verilator build."""
    return test["top"] + "_" + hashlib.sha1(" ".join(test["files"]).encode()).hexdigest()[:8]


def verilator_build(name, top, files, defines, args, log):
    obj = os.path.join(args.build, "verilator_cov" if args.coverage else "verilator", name)
    os.makedirs(obj, exist_ok=True)
    cmd = ["verilator", "--binary", "--timing", "--assert", "-Wno-fatal",
           "-Wno-lint", "-Wno-style", "--x-assign", "unique", "--x-initial", "unique",
           "-j", str(args.build_jobs), "--top-module", top, "-Mdir", obj, "-o", "sim"]
    if args.coverage:
        cmd += ["--coverage-line", "--coverage-user"]
    cmd += defines + file_args(files)
    return run(cmd, log, args.build_timeout), os.path.join(obj, "sim")


def simulate(test, args, exe=None, listed=None):
    build = args.build
    logdir = os.path.join(build, "logs", args.sim + ("_netlist" if args.netlist else ""))
    os.makedirs(logdir, exist_ok=True)
    log = os.path.join(logdir, test["name"] + ".log")
    if os.path.exists(log):
        os.remove(log)
    start = time.time()
    plus = [f"+seed={args.seed}"]
    case_dir = os.path.join(build, "cases", test["name"])
    if test["kind"] == "case":
        generators = [[sys.executable, "dv/model/gen_case.py", test["name"], case_dir]]
        files, top = TB_FILES[test["variant"]], "asw_tb"
        defines = TB_DEFINES[test["variant"]]
        if args.netlist:
            files, missing = netlist_files(test["variant"], args.netlist)
            if missing:
                return test["name"], "ERROR", "missing " + " ".join(missing), time.time() - start
    else:
        generators = [[sys.executable, script, case_dir] for script in test["gen"]]
        files, top, defines = test["files"], test["top"], []
        plus += test["plusargs"]
    for generator in generators:
        if run(generator, log, 600) != 0:
            return test["name"], "ERROR", "case generation failed", time.time() - start
        plus.append(f"+case={case_dir}")
    # A listed test runs past its first error, so that every later check reports
    error_limit = ERROR_LIMIT if listed else 20
    if args.sim == "poppy":
        cmd = ["poppy", "sim", "--top", top, "--seed", str(args.seed),
               "--timescale", "1ns/1ps", "--stop-after-errors", str(error_limit),
               "--cache", os.path.join(build, "poppy_cache")]
        if args.random_state:
            cmd += ["--two-state=random:%d" % args.seed, "--two-state-module", args.random_state]
        if args.netlist:
            cmd += ["-nospecify"]
        cmd += defines + file_args(files) + plus
        status = run(cmd, log, args.timeout)
    else:
        extra = []
        if args.coverage:
            data = os.path.join(args.coverage, test["name"] + ".dat")
            if os.path.exists(data):
                os.remove(data)
            extra = ["+verilator+coverage+file+" + data]
        if listed:
            extra.append(f"+verilator+error+limit+{error_limit}")
        status = run([exe] + plus + extra + [f"+verilator+seed+{args.seed}",
                                             "+verilator+rand+reset+2"], log, args.timeout)
    with open(log, errors="replace") as handle:
        lines = handle.read().splitlines()
    passed = any(line.startswith("TEST PASSED: ") for line in lines)
    failed = any(line.startswith("TEST FAILED: ") for line in lines)
    perf = [line.strip() for line in lines if line.startswith(("PERF ", "BYTES "))]

    # Under the raised error limit Verilator can end a run with errors by $finish and exit 0
    errors = [line.strip() for line in lines if ERROR_LINE.search(line)] if listed else []
    if status == "timeout":
        verdict, why = "ERROR", "wall-clock time-out"
    elif status == 0 and passed and not failed and not errors:
        verdict, why = "PASS", ""
    else:
        verdict, why = "FAIL", f"exit {status}" + ("" if passed or failed else ", no verdict line")
        if listed:
            problem = other_errors(lines, status, listed["pattern"])
            if passed and errors:
                problem = "an error beside the passed verdict: " + errors[0]
            if problem:
                why += "; not the listed failure alone: " + problem
            else:
                verdict = "KNOWN"
    for line in perf:
        why += (" " if why else "") + line
    return test["name"], verdict, why, time.time() - start


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--sim", choices=["poppy", "verilator"], default="poppy")
    parser.add_argument("--list", default="dv/tests/tests.txt")
    parser.add_argument("--known", default="dv/tests/known_issues.txt")
    parser.add_argument("--only", nargs="*", default=None)
    parser.add_argument("--build", default="build")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--jobs", type=int, default=max(1, (os.cpu_count() or 2) // 2))
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("--random-state", default="")
    parser.add_argument("--coverage", default="",
                        help="Verilator only: build with line and branch coverage, one file a test in DIR")
    parser.add_argument("--build-jobs", type=int, default=2)
    parser.add_argument("--build-timeout", type=int, default=3600,
                        help="Verilator only: wall-clock limit of one build in seconds")
    parser.add_argument("--netlist", default="",
                        help="Poppy only: run top-level cases on the netlists DIR/TOP/TOP.v from X")
    args = parser.parse_args()
    args.build = os.path.abspath(args.build)
    if args.netlist:
        if args.sim != "poppy" or args.random_state:
            raise SystemExit("--netlist needs --sim poppy and no --random-state")
        args.netlist = os.path.abspath(args.netlist)
    if args.coverage:
        if args.sim != "verilator":
            raise SystemExit("--coverage needs --sim verilator")
        args.coverage = os.path.abspath(args.coverage)
        os.makedirs(args.coverage, exist_ok=True)
        if args.only is None:
            for name in os.listdir(args.coverage):
                if name.endswith(".dat"):
                    os.remove(os.path.join(args.coverage, name))

    tests = read_list(args.list)
    if args.only is not None:
        tests = [t for t in tests if t["name"] in args.only]
        missing = set(args.only) - {t["name"] for t in tests}
        if missing:
            raise SystemExit("unknown tests: " + " ".join(sorted(missing)))
    if args.netlist and any(t["kind"] != "case" for t in tests):
        raise SystemExit("--netlist runs top-level cases only")
    known = read_known(args.known)

    executables = {}
    results = []
    if args.sim == "verilator":
        logdir = os.path.join(args.build, "logs", "verilator")
        os.makedirs(logdir, exist_ok=True)
        builds = {}
        for test in tests:
            if test["kind"] == "case":
                builds.setdefault("tb_" + test["variant"],
                                  ("asw_tb", TB_FILES[test["variant"]], TB_DEFINES[test["variant"]]))
            else:
                builds.setdefault(build_key(test), (test["top"], test["files"], []))
        def build(item):
            name, (top, files, defines) = item
            log = os.path.join(logdir, "build_" + name + ".log")
            if os.path.exists(log):
                os.remove(log)
            status, exe = verilator_build(name, top, files, defines, args, log)
            return name, exe if status == 0 else None

        # The two top-level builds take longest, so they start first
        order = sorted(builds.items(), key=lambda item: not item[0].startswith("tb_"))
        workers = max(1, args.jobs // args.build_jobs)
        with concurrent.futures.ThreadPoolExecutor(max_workers=workers) as pool:
            executables.update(pool.map(build, order))

    def job(test):
        if args.sim == "verilator":
            key = "tb_" + test["variant"] if test["kind"] == "case" else build_key(test)
            if executables.get(key) is None:
                return test["name"], "ERROR", "build failed", 0.0
            return simulate(test, args, executables[key], known.get(test["name"]))
        return simulate(test, args, listed=known.get(test["name"]))

    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for name, verdict, why, seconds in pool.map(job, tests):
            if verdict == "KNOWN":
                why += "; known issue: " + known[name]["reason"]
            elif verdict == "PASS" and name in known:
                why = "listed as a known issue but passed"
            elif name in known:
                why += "; listed for: " + known[name]["message"]
            results.append((name, verdict))
            print(f"{verdict:5} {name} [{args.sim}, {seconds:.0f} s] {why}".rstrip(), flush=True)

    passed = sum(1 for _, v in results if v == "PASS")
    failed = sum(1 for _, v in results if v in ("FAIL", "ERROR"))
    listed = sum(1 for _, v in results if v == "KNOWN")
    if listed:
        print(f"known issues: {listed} tests failed as listed in {args.known}")
    pruned = [name for name, v in results if v == "PASS" and name in known]
    if pruned:
        print(f"listed in {args.known} but passed: " + " ".join(pruned))
    print(f"{args.sim}: {passed} passed, {failed} failed")
    sys.exit(1 if failed or not results else 0)


if __name__ == "__main__":
    main()
