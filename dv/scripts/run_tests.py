#!/usr/bin/env python3
"""Run the tests of dv/tests.list under the simulator and under Verilator."""

import argparse
import concurrent.futures
import hashlib
import json
import os
import shlex
import shutil
import signal
import subprocess
import sys
import threading
import time
from pathlib import Path

SIMULATORS = ("sim", "verilator")

# compiler levels that a build may name with opt=LEVEL, each passed as -O<LEVEL>
OPT_LEVELS = ("0", "1", "2", "s")


def parse_tests(path):
    tests = []
    for number, raw in enumerate(Path(path).read_text().splitlines(), 1):
        words = raw.split("#")[0].split()
        if not words:
            continue
        if len(words) < 2:
            raise SystemExit(f"{path}:{number}: expected a name and a file list")
        test = {"name": words[0], "files": words[1], "top": words[0], "seed": 1,
                "module": None, "timeout": None, "plus": [], "opt": None}
        for word in words[2:]:
            key, _, value = word.partition("=")
            if not value:
                test["top"] = word
            elif key == "seed":
                test["seed"] = int(value)
            elif key == "randinit":
                test["module"] = value
            elif key == "timeout":
                test["timeout"] = int(value)
            elif key == "plus":
                test["plus"].append(value)
            elif key == "opt" and value in OPT_LEVELS:
                test["opt"] = value
            else:
                raise SystemExit(f"{path}:{number}: unknown option {word}")
        tests.append(test)

    # one build serves every test of its file list and top, so they must agree on its level
    levels = {}
    for test in tests:
        key = (test["files"], test["top"])
        first = levels.setdefault(key, test)
        if first["opt"] != test["opt"]:
            raise SystemExit(f"{path}: {first['name']} and {test['name']} share a build but give "
                             f"opt={first['opt']} and opt={test['opt']}")
    return tests


def parse_known(path):
    known = {}
    if path and Path(path).is_file():
        for raw in Path(path).read_text().splitlines():
            words = raw.split("#")[0].split(None, 1)
            if words:
                known[words[0]] = words[1].strip() if len(words) > 1 else "no reason given"
    return known


running = set()
running_lock = threading.Lock()


def wait_for(process, timeout):
    """Reap the command with wait4, which also gives the processor time of its whole tree: every
    process of it that was itself reaped by its parent (compilers under make, solvers) counts."""
    deadline = None if timeout is None else time.monotonic() + timeout
    delay = 0.01
    while True:
        pid, status, usage = os.wait4(process.pid, os.WNOHANG)
        if pid:
            process.returncode = os.waitstatus_to_exitcode(status)
            return process.returncode, usage.ru_utime + usage.ru_stime
        if deadline is not None and time.monotonic() > deadline:
            raise subprocess.TimeoutExpired(process.args, timeout)
        time.sleep(delay)
        delay = min(2 * delay, 0.2)


def execute(command, log, cwd, timeout, cpu_seconds=None, env=None, usage=None):
    """Run one command into its log. Its processor time (user and system, in seconds) is added to
    usage["cpu"] when usage is given."""
    with open(log, "a") as out:
        out.write("$ " + shlex.join(command) + "\n")
        if cpu_seconds and not shutil.which(command[0]):
            out.write(f"{command[0]}: not found\n")
            return "missing tool"
        if cpu_seconds:
            out.write(f"limited to {cpu_seconds} s of processor time in each process\n")
            command = ["sh", "-c", 'ulimit -t "$0" && exec "$@"', str(cpu_seconds)] + command
        out.flush()
        try:
            process = subprocess.Popen(command, cwd=cwd, stdout=out, stderr=subprocess.STDOUT,
                                       start_new_session=True, env=env)
        except FileNotFoundError as error:
            out.write(f"{error}\n")
            return "missing tool"
        with running_lock:
            running.add(process)
        try:
            status, seconds = wait_for(process, timeout)
            if usage is not None:
                usage["cpu"] = usage.get("cpu", 0.0) + seconds
            out.write(f"processor time {seconds:.1f} s\n")
            return status
        except subprocess.TimeoutExpired:
            out.write(f"timed out after {timeout} s\n")
            return "timeout"
        finally:
            # A command past its limit is ended with its whole process group, so that the make
            # and compilers that Verilator starts do not go on running. The group is signalled
            # before the command is reaped, while its id cannot yet be reused.
            if process.returncode is None:
                os.killpg(process.pid, signal.SIGKILL)
                _, status, ended = os.wait4(process.pid, 0)
                process.returncode = os.waitstatus_to_exitcode(status)
                if usage is not None:
                    usage["cpu"] = usage.get("cpu", 0.0) + ended.ru_utime + ended.ru_stime
            with running_lock:
                running.discard(process)


def stop_running(number, _):
    """End the process group of every command still running, as their own sessions keep them
    from the signals that end the runner."""
    with running_lock:
        for process in running:
            if process.poll() is None:
                os.killpg(process.pid, signal.SIGKILL)
    print(f"stopped by signal {number}", flush=True)
    os._exit(1)


def sim_commands(test, args, work):
    fields = {"work": work, "files": test["files"], "top": test["top"],
              "seed": test["seed"], "module": test["module"]}
    command = shlex.split(args.sim_cmd.format(**fields))
    if test["module"]:
        command += shlex.split(args.sim_random_init.format(**fields))
    return [command + test["plus"]]


# Tests with the same file list and top share one build, made by the first that needs it. The
# build carries line coverage, so the coverage target can take the data of these runs. Its
# command must stay the same from run to run: Verilator then skips a build whose sources are
# unchanged, and the coverage target relies on that to reuse the builds of the test run. The
# compile job count therefore reaches the build's make through MAKEFLAGS and not through -j,
# which Verilator would record, and the output is grouped into a fixed number of files, which -j
# would otherwise set.
OUTPUT_GROUPS = 2
shared_builds = {}
shared_builds_lock = threading.Lock()


def verilator_work(out, test):
    digest = hashlib.sha1(test["files"].encode()).hexdigest()[:8]
    work = Path(out).resolve() / "verilator" / f"{test['top']}-{digest}"
    return work, f"{work}/V{test['top']}"


def build_env(out, root, jobs):
    """Every build compiles the same Verilator runtime and model sources, so a compiler cache,
    where one is installed, lets the builds after the first take those objects from it."""
    env = dict(os.environ)
    env["MAKEFLAGS"] = f"-j{max(1, jobs)}"
    if shutil.which("ccache"):
        env.update(OBJCACHE="ccache", CCACHE_DIR=str(Path(out).resolve() / "ccache"),
                   CCACHE_BASEDIR=str(root))
    return env


def verilator_build(test, args, root, log, cpu_seconds):
    key = (test["files"], test["top"])
    with shared_builds_lock:
        entry = shared_builds.setdefault(key, {"lock": threading.Lock(), "status": None})
    work, binary = verilator_work(args.out, test)
    with entry["lock"]:
        if entry["status"] is None:
            work.mkdir(parents=True, exist_ok=True)
            entry["usage"] = {}
            build = ["verilator", "--binary", "--timing", "--assert", "--coverage-line",
                     "-Wno-fatal", "-Wno-lint", "-Wno-style", "--x-assign", "unique",
                     "--x-initial", "unique", "--output-groups", str(OUTPUT_GROUPS),
                     "--top-module", test["top"], "-f", test["files"], "-Mdir", str(work),
                     "-o", binary]
            if test["opt"]:
                build += [word for variable in ("OPT_FAST", "OPT_SLOW", "OPT_GLOBAL")
                          for word in ("-MAKEFLAGS", f"{variable}=-O{test['opt']}")]
            entry["status"] = execute(build, log, root, None, cpu_seconds,
                                      build_env(args.out, root, args.jobs), entry["usage"])
            entry["log"] = log
            return entry["status"], binary, entry["usage"].get("cpu", 0.0)
        if entry["log"] != log:
            with open(log, "a") as out:
                out.write(f"shared build of {test['top']} from {test['files']}, "
                          f"logged in {entry['log']}\n")
    return entry["status"], binary, None


def verilator_commands(test, binary, coverage):
    run = [binary, f"+verilator+seed+{test['seed']}", "+verilator+error+limit+100",
           f"+verilator+coverage+file+{coverage}"]
    if test["module"]:
        run.append("+verilator+rand+reset+2")
    return [run + test["plus"]]


def file_digest(path):
    digest = hashlib.sha1()
    with open(path, "rb") as data:
        for block in iter(lambda: data.read(1 << 20), b""):
            digest.update(block)
    return digest.hexdigest()


def record_run(record, binary, commands, verdict):
    """Note what a Verilator run executed and how it ended, for the coverage target."""
    record.write_text(json.dumps({"binary": file_digest(binary), "commands": commands,
                                  "verdict": verdict}) + "\n")


def verdict_of(log, test):
    lines = log.read_text(errors="replace").splitlines()
    if any(line.startswith("FAIL") for line in lines):
        return "reported FAIL"
    # Verilator goes on past a failed assertion of the RTL below the error limit, so its message
    # alone fails the run.
    if any("%Error" in line for line in lines):
        return "error reported"
    if f"PASS {test['name'] if test['plus'] else test['top']}" not in (
            line.strip() for line in lines):
        return "no PASS line"
    return None


def run_one(test, simulator, args):
    root = Path(args.root).resolve()
    work = (Path(args.out).resolve() / test["name"] / simulator)
    work.mkdir(parents=True, exist_ok=True)
    log = work.parent / f"{simulator}.log"
    log.write_text("")
    record = work / "run.json"
    record.unlink(missing_ok=True)
    start = time.monotonic()
    verdict = None
    binary = None
    build_cpu = None
    usage = {}
    commands = []
    if not (root / test["files"]).is_file():
        verdict = f"missing file list {test['files']}"
    else:
        timeout = test["timeout"] or args.timeout
        if simulator == "sim":
            commands = sim_commands(test, args, str(work))
        else:
            (work / "coverage.dat").unlink(missing_ok=True)
            status, binary, build_cpu = verilator_build(test, args, root, log,
                                                        args.build_cpu_seconds)
            commands = verilator_commands(test, binary, work / "coverage.dat") if status == 0 else []
            if status != 0:
                verdict = f"build exit {status}"
                build_log = shared_builds[build_key(test)].get("log")
                if build_log and Path(build_log).is_file() and build_log != log:
                    tail = Path(build_log).read_text(errors="replace").splitlines()[-15:]
                    with open(log, "a") as out:
                        out.write("".join(f"{line}\n" for line in tail))
        for command in commands:
            status = execute(command, log, root, timeout, usage=usage)
            if status != 0:
                verdict = f"exit {status}"
                break
        if verdict is None:
            verdict = verdict_of(log, test)
    if binary and commands:
        record_run(record, binary, [[str(word) for word in c] for c in commands], verdict)
    times = {"wall": time.monotonic() - start, "build_cpu": build_cpu,
             "run_cpu": usage.get("cpu", 0.0)}
    return test, simulator, verdict, times, log


def build_key(test):
    return test["files"], test["top"]


def run_key(test, simulator):
    """Runs with equal keys execute the same command."""
    return (simulator, test["files"], test["top"], test["seed"], test["module"], tuple(test["plus"]),
            test["timeout"], test["opt"])


def root_path(args):
    return Path(args.root).resolve()


def previous_times(path):
    """Processor time of each build and run of an earlier run in the same folder, if any."""
    times = {}
    if path.is_file():
        for line in path.read_text().splitlines()[1:]:
            fields = line.split("\t")
            try:
                times[(fields[0], fields[1])] = (float(fields[4]), float(fields[5]))
            except (IndexError, ValueError):
                continue
    return times


def write_times(path, rows):
    header = ("test", "simulator", "verdict", "wall_s", "build_cpu_s", "run_cpu_s")
    path.write_text("".join("\t".join(row) + "\n" for row in [header] + sorted(rows)))


# Without an earlier run, the large top's build and runs are taken as the longest, then the small
# top's, and a top-level run as longer the later its wall-clock limit.
def estimate_build(test, earlier):
    if earlier.get(build_key(test), 0.0) > 0:
        return earlier[build_key(test)]
    if not test["files"].startswith("dv/tb/"):
        return 150.0
    return 1000.0 if "large" in test["top"] else 500.0


def estimate_run(test, simulator, estimates):
    if (test["name"], simulator) in estimates:
        return estimates[(test["name"], simulator)][1]
    if simulator == "verilator" and test["files"].startswith("dv/tb/"):
        return (test["timeout"] or 1200) / 3
    return 20.0


def schedule(work, args, root, finished):
    """Run the jobs of work, each (cost, job), on args.jobs slots, the costliest ready job first."""
    pending = [job for _, job in work]
    condition = threading.Condition()

    def ready(job):
        if job[0] == "build" or job[2] != "verilator":
            return True
        entry = shared_builds.get(build_key(job[1]))
        return entry is not None and entry["status"] is not None

    def perform(job):
        test = job[1]
        if job[0] == "build":
            work_dir, _ = verilator_work(args.out, test)
            status, _, cpu = verilator_build(test, args, root, work_dir / "build.log",
                                             args.build_cpu_seconds)
            state = "built" if status == 0 else f"FAIL build exit {status},"
            print(f"{state} {test['top']} from {test['files']} "
                  f"({cpu or 0.0:.1f}s of processor time), log {work_dir / 'build.log'}", flush=True)
            return None
        return run_one(test, job[2], args)

    def worker():
        while True:
            with condition:
                while True:
                    if not pending:
                        return
                    index = next((i for i, job in enumerate(pending) if ready(job)), None)
                    if index is not None:
                        break
                    condition.wait()
                job = pending.pop(index)
            try:
                result = perform(job)
            except Exception as error:  # a runner fault must fail its job, not stall the others
                if job[0] == "build":
                    with shared_builds_lock:
                        entry = shared_builds.setdefault(build_key(job[1]), {"lock": threading.Lock()})
                        entry.setdefault("usage", {})
                        entry["status"] = f"runner error {error!r}"
                        entry.setdefault("log", None)
                    result = None
                else:
                    result = (job[1], job[2], f"runner error {error!r}",
                              {"wall": 0.0, "build_cpu": None, "run_cpu": 0.0}, Path(os.devnull))
            with condition:
                finished(job, result)
                condition.notify_all()

    threads = [threading.Thread(target=worker) for _ in range(max(1, args.jobs))]
    for thread in threads:
        thread.start()
    for thread in threads:
        thread.join()


def main():
    for number in (signal.SIGINT, signal.SIGTERM, signal.SIGHUP):
        signal.signal(number, stop_running)
    parser = argparse.ArgumentParser()
    parser.add_argument("--list", default="dv/tests.list")
    parser.add_argument("--known", default="dv/known_failures.txt")
    parser.add_argument("--out", default="build/shared/tests")
    parser.add_argument("--root", default=".")
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--only", action="append", help="run only this test")
    parser.add_argument("--simulators", default=",".join(SIMULATORS))
    parser.add_argument("--verilator-only", help="file of tests that run under Verilator alone")
    parser.add_argument("--timeout", type=int, default=1200)
    parser.add_argument("--build-cpu-seconds", type=int, default=3600,
                        help="processor time that each process of a Verilator build may take; a "
                        "limit in processor time holds on a loaded machine, where wall time does not")
    parser.add_argument("--sim-cmd", required=True)
    parser.add_argument("--sim-random-init", default="")
    args = parser.parse_args()

    tests = parse_tests(Path(args.root) / args.list)
    known = parse_known(Path(args.root) / args.known)
    if args.only:
        missing = set(args.only) - {t["name"] for t in tests}
        if missing:
            raise SystemExit(f"not in {args.list}: {' '.join(sorted(missing))}")
        tests = [t for t in tests if t["name"] in args.only]
    simulators = [s for s in args.simulators.split(",") if s]
    jobs = [(t, s) for t in tests for s in simulators]
    if args.verilator_only:
        if not (Path(args.root) / args.verilator_only).is_file():
            raise SystemExit(f"missing {args.verilator_only}")
        alone = parse_known(Path(args.root) / args.verilator_only)
        missing = set(alone) - {t["name"] for t in parse_tests(Path(args.root) / args.list)}
        if missing:
            raise SystemExit(f"{args.verilator_only} names tests not in {args.list}: "
                             f"{' '.join(sorted(missing))}")
        jobs = [(t, s) for t, s in jobs if s != "sim" or t["name"] not in alone]

    # A test whose settings equal those of an earlier test under the same simulator shares its run.
    leaders = {}
    follows = {}
    for test, simulator in jobs:
        leader = leaders.setdefault(run_key(test, simulator), test)
        if leader is not test:
            follows.setdefault((leader["name"], simulator), []).append(test)
    runs = [(t, s) for t, s in jobs if leaders[run_key(t, s)] is t]

    # processor time of every build and run, in seconds, also kept in times.tsv beside the logs
    summary = Path(args.out) / "times.tsv"
    summary.parent.mkdir(parents=True, exist_ok=True)
    estimates = previous_times(summary)
    build_estimates = {}
    for test in tests:
        cpu = estimates.get((test["name"], "verilator"), (0.0, 0.0))[0]
        build_estimates[build_key(test)] = max(build_estimates.get(build_key(test), 0.0), cpu)
    charged = set()
    rows = []
    totals = {}
    counts = {"passed": 0, "failed": 0, "known": 0}
    started = time.monotonic()

    def report(test, simulator, verdict, times, log, leader=None):
        reason = known.get(f"{test['name']}:{simulator}") or known.get(test["name"])
        if leader:
            label = f"{test['name']} {simulator} (the run of {leader})"
            times = {"wall": 0.0, "build_cpu": None, "run_cpu": 0.0}
        else:
            cpu = f"run {times['run_cpu']:.1f}s"
            if times["build_cpu"] is not None:
                cpu = f"build {times['build_cpu']:.1f}s, {cpu}"
            label = f"{test['name']} {simulator} {times['wall']:.1f}s ({cpu} of processor time)"
        build_cpu = times["build_cpu"] or 0.0
        rows.append((test["name"], simulator, "pass" if verdict is None else "fail",
                     f"{times['wall']:.1f}", f"{build_cpu:.1f}", f"{times['run_cpu']:.1f}"))
        total = totals.setdefault(simulator, [0.0, 0.0])
        total[0] += build_cpu
        total[1] += times["run_cpu"]
        if verdict is None:
            counts["passed"] += 1
            note = f" (listed as a known failure: {reason})" if reason else ""
            print(f"PASS {label}{note}", flush=True)
        else:
            counts["failed"] += 1
            if reason:
                counts["known"] += 1
                print(f"FAIL {label} {verdict}, known failure: {reason}", flush=True)
            else:
                print(f"FAIL {label} {verdict}, log {log}", flush=True)
                tail = log.read_text(errors="replace").splitlines()[-15:]
                print("".join(f"    {line}\n" for line in tail), end="", flush=True)
        # rewritten after every run, so that a run stopped early leaves the times it took
        write_times(summary, rows)

    def finished(job, result):
        if job[0] == "build":
            return
        test, simulator, verdict, times, log = result
        # a build's processor time goes with the first of its runs to end
        entry = shared_builds.get(build_key(test))
        if simulator == "verilator" and entry and build_key(test) not in charged:
            charged.add(build_key(test))
            times = dict(times, build_cpu=entry.get("usage", {}).get("cpu", 0.0))
        report(test, simulator, verdict, times, log)
        for other in follows.get((test["name"], simulator), []):
            report(other, simulator, verdict, times, log, leader=test["name"])

    # Builds are separate jobs, and a run becomes ready once its build has ended, so that no job
    # slot waits on a build. The longest chain of work goes first: a build with the longest run
    # that needs it, then the longest runs.
    work = []
    builders = {}
    if "verilator" in simulators:
        for test, simulator in runs:
            if simulator == "verilator":
                builders.setdefault(build_key(test), test)
    longest = {}
    for test, simulator in runs:
        cost = estimate_run(test, simulator, estimates)
        work.append((cost, ("run", test, simulator)))
        if simulator == "verilator":
            longest[build_key(test)] = max(longest.get(build_key(test), 0.0), cost)
    for key, test in builders.items():
        work.append((estimate_build(test, build_estimates) + longest[key], ("build", test)))
    work.sort(key=lambda item: -item[0])
    schedule(work, args, root_path(args), finished)

    write_times(summary, rows)
    passed, failed, known_failed = counts["passed"], counts["failed"], counts["known"]
    for simulator, (build_cpu, run_cpu) in sorted(totals.items()):
        print(f"{simulator}: {build_cpu:.0f} s of processor time in builds, {run_cpu:.0f} s in runs")
    print(f"{time.monotonic() - started:.0f} s of wall time, times of each build and run in {summary}")
    if not jobs:
        print("no tests selected")
    # The closing count leaves out the failures listed as known, which are reported on their own
    # line and do not fail the target.
    if known_failed:
        print(f"{known_failed} known failures, listed in {args.known}, are not counted below")
    print(f"{passed} passed, {failed - known_failed} failed")
    sys.exit(1 if failed > known_failed or not jobs else 0)


if __name__ == "__main__":
    main()
