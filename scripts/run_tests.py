#!/usr/bin/env python3
"""Test runner for the registered testbenches."""

import argparse
import concurrent.futures
import glob
import json
import os
import shlex
import shutil
import subprocess
import sys
import threading
import time

BUILD_SIZES = {"large": 8, "small": 2}
# Trellis steps per engine and clock of each build
BUILD_STEPS = {"large": 2, "small": 1}
# Time limit of one testbench compile, Verilator and C++ together. CI shares the cores with the
# other steps, and the large build's top-level coverage compile takes about 25 minutes there.
COMPILE_SECONDS = 3600
# A generated C++ file above this size fails the compile. GCC takes minutes on such a file even at -O1, and it
# is a sign that Verilator has inlined a test library into one function (see Implementation, Adding files and tests).
MAX_CPP_BYTES = 8_000_000
# Coverage counters slow the simulation down, so a test's time limit is stretched by this factor
COVERAGE_TIME_FACTOR = 3
BAD_WORDS = ("FAIL", "%Error", "%Fatal")


class Test:
    def __init__(self, name, top, filelist, builds, max_seconds, gen_cmd, plusargs, origin, params=()):
        self.name = name
        self.top = top
        self.filelist = filelist
        self.builds = builds
        self.max_seconds = max_seconds
        self.gen_cmd = gen_cmd
        self.plusargs = plusargs
        self.params = params
        self.origin = origin


def read_registry():
    tests = {}
    errors = []
    for path in sorted(glob.glob("dv/tests/*.list")):
        if os.path.basename(path) == "known_failures.list":
            continue
        with open(path) as handle:
            for number, line in enumerate(handle, 1):
                fields = line.split("#", 1)[0].split()
                if not fields:
                    continue
                origin = f"{path}:{number}"
                if len(fields) < 6:
                    errors.append(f"{origin}: expected at least 6 fields, got {len(fields)}")
                    continue
                name, top, filelist, builds, seconds, gen_cmd = fields[:6]
                try:
                    max_seconds = int(seconds)
                except ValueError:
                    errors.append(f"{origin}: max_seconds '{seconds}' is not a number")
                    continue
                if name in tests:
                    errors.append(f"{origin}: test {name} already registered at {tests[name].origin}")
                    continue
                # A -G token sets a testbench parameter at compile time instead of a plusarg
                params = tuple(field for field in fields[6:] if field.startswith("-G"))
                plusargs = [field for field in fields[6:] if not field.startswith("-G")]
                tests[name] = Test(name, top, filelist, builds.split(","), max_seconds, gen_cmd,
                                   plusargs, origin, params)
    return tests, errors


def read_known_failures():
    path = "dv/tests/known_failures.list"
    names = set()
    if os.path.exists(path):
        with open(path) as handle:
            for line in handle:
                fields = line.split("#", 1)[0].split()
                names.update(fields[:1])
    return names


def run_logged(command, log_path, seconds, env=None, mode="w"):
    """Run a command with its output in a log, return (exit code or None on timeout, seconds)."""
    start = time.monotonic()
    with open(log_path, mode) as log:
        try:
            result = subprocess.run(command, stdout=log, stderr=subprocess.STDOUT,
                                    timeout=seconds, env=env, stdin=subprocess.DEVNULL)
            code = result.returncode
        except subprocess.TimeoutExpired:
            code = None
        except OSError as error:
            log.write(f"cannot run {command[0]}: {error}\n")
            code = 127
    return code, time.monotonic() - start


def tail(path, lines=15):
    try:
        with open(path, errors="replace") as handle:
            return "".join(handle.readlines()[-lines:])
    except OSError:
        return ""


class CompileCache:
    """One Verilator build per testbench top and file list, shared by the tests that use it."""

    def __init__(self, out_root, build, jobs, say, coverage=False):
        self.root = os.path.abspath(os.path.join(out_root, build,
                                                 "obj-cov" if coverage else "obj"))
        self.build = build
        self.coverage = coverage
        self.jobs = jobs
        self.say = say
        self.lock = threading.Lock()
        self.entries = {}

    def get(self, test, sources):
        key = (test.top, test.filelist, test.params)
        with self.lock:
            entry = self.entries.get(key)
            owner = entry is None
            if owner:
                entry = {"done": threading.Event(), "result": None}
                self.entries[key] = entry
        if owner:
            entry["result"] = self.compile(test, sources)
            entry["done"].set()
        else:
            entry["done"].wait()
        return entry["result"]

    def compile(self, test, sources):
        """Return (kind, reason, binary, log)."""
        name = test.top + "-" + test.filelist.replace("/", "_").replace(".f", "")
        name += "".join("-" + param[2:].replace("=", "") for param in test.params)
        folder = os.path.join(self.root, name)
        log = os.path.join(folder, "compile.log")
        os.makedirs(folder, exist_ok=True)
        # A test's own parameters come after the build's, and Verilator takes the last of each
        params = [f"-GS={BUILD_SIZES[self.build]}", f"-GSTEPS={BUILD_STEPS[self.build]}"] + list(test.params)
        self.say(f"compiling {test.top} from {test.filelist} with {' '.join(params)}")
        start = time.monotonic()
        # Verilate without build jobs, which would merge the generated files into a few
        # and hide a huge one from the size check below
        command = ["verilator", "--cc", "--exe", "--main", "--timing", "--assert", "-Wno-fatal",
                   "--verilate-jobs", str(self.jobs), "-Mdir", folder, "--top-module", test.top,
                   *params,
                   "--output-split", "5000", "--output-split-cfuncs", "500",
                   # Start every register and memory from random values, drawn at run time
                   "--x-assign", "unique", "--x-initial", "unique",
                   # Skip the gate dedupe pass: it finds nothing to merge in these designs and
                   # takes four fifths of the top-level testbench's Verilator time
                   "-fno-dedup"]
        if self.coverage:
            command += ["--coverage-line", "--coverage-user"]
        for path in sources:
            command += ["-f", path]
        code, _ = run_logged(command, log, COMPILE_SECONDS)
        if code is None:
            return "timeout", "compile timed out", None, log
        if code != 0:
            return "compile", f"compile failed, see {log}", None, log
        verilator_seconds = time.monotonic() - start

        # Check the size of every generated C++ file
        largest, problem = check_cpp_sizes(folder, test.top)
        with open(log, "a") as handle:
            handle.write(f"{problem or 'largest generated C++ file'}: {largest[1]} ({largest[0]} bytes)\n")
        if problem:
            return "compile", f"{problem}: {largest[1]} ({largest[0] / 1e6:.1f} MB)", None, log

        # Build the C++ at -O1, which runs the tests three to four times as fast as -O0
        command = ["make", "-C", folder, "-f", f"V{test.top}.mk", "-j", str(self.jobs),
                   "OPT_FAST=-O1", "OPT_SLOW=-O1", "OPT_GLOBAL=-O1"]
        # Reuse the objects of unchanged files, such as Verilator's runtime library and most of
        # a mutant's model, when ccache is installed. ccache takes the precompiled header that
        # Verilator includes in each file only with this sloppiness.
        env = None
        if shutil.which("ccache"):
            command.append("OBJCACHE=ccache")
            env = dict(os.environ, CCACHE_SLOPPINESS="pch_defines,time_macros")
        code, _ = run_logged(command, log, COMPILE_SECONDS - (time.monotonic() - start), env, "a")
        seconds = time.monotonic() - start
        if code is None:
            return "timeout", "compile timed out", None, log
        if code != 0:
            return "compile", f"compile failed, see {log}", None, log
        self.say(f"compiled {test.top} in {seconds:.0f} s (Verilator {verilator_seconds:.0f} s, "
                 f"C++ {seconds - verilator_seconds:.0f} s), largest generated file "
                 f"{largest[0] / 1e6:.2f} MB")
        return "pass", "", os.path.join(folder, f"V{test.top}"), log


def check_cpp_sizes(folder, top):
    """Return ((bytes, name) of the largest generated C++ file, problem or None)."""
    # Take the files that the model's makefile compiles, so that a file left by an earlier
    # Verilator run in the same folder is not counted, and every header
    names = []
    lists = os.path.join(folder, f"V{top}_classes.mk")
    try:
        with open(lists) as handle:
            text = handle.read().replace("\\\n", " ")
    except OSError:
        return (0, "none"), f"no file list {lists}"
    for line in text.splitlines():
        fields = line.split()
        if len(fields) > 2 and fields[0].startswith(("VM_CLASSES_", "VM_SUPPORT_")) and fields[1] == "+=":
            names += [field + ".cpp" for field in fields[2:]]
    if not names:
        return (0, "none"), f"no generated C++ file named in {lists}"
    names += [name for name in os.listdir(folder) if name.startswith(f"V{top}") and name.endswith(".h")]
    sizes = []
    for name in names:
        path = os.path.join(folder, name)
        if not os.path.exists(path):
            return (0, name), "generated C++ file missing"
        sizes.append((os.path.getsize(path), name))
    largest = max(sizes)
    if largest[0] > MAX_CPP_BYTES:
        return largest, f"generated C++ file over {MAX_CPP_BYTES / 1e6:.0f} MB"
    return largest, None


def test_sources(test, build):
    return [f"rtl/rsc_{build}.f", "dv/models/models.f", "dv/chk.f", test.filelist]


def run_test(test, build, seed, out_root, compiler, say, coverage=False):
    max_seconds = test.max_seconds * (COVERAGE_TIME_FACTOR if coverage else 1)
    out = os.path.abspath(os.path.join(out_root, build, test.name))
    os.makedirs(out, exist_ok=True)
    # Drop the logs and the model case of an earlier run, so a new SEED writes new vectors
    for log in ("gen.log", "run.log", "coverage.dat", "case.txt"):
        if os.path.exists(os.path.join(out, log)):
            os.remove(os.path.join(out, log))
    start = time.monotonic()

    def result(verdict, reason, kind, log=None):
        return verdict, reason, time.monotonic() - start, log, kind

    # Check the inputs exist
    sources = test_sources(test, build)
    for path in sources:
        if not os.path.exists(path):
            return result("FAIL", f"missing {path}", "missing")

    # Make model vectors
    if test.gen_cmd != "-":
        command = (test.gen_cmd.replace("{BUILD}", build).replace("{SEED}", str(seed))
                   .replace("{OUT}", out))
        say(f"{test.name}: generating vectors")
        log = os.path.join(out, "gen.log")
        env = dict(os.environ, PYTHONPATH=os.pathsep.join(
            filter(None, [os.path.abspath("model"), os.environ.get("PYTHONPATH")])))
        code, _ = run_logged(shlex.split(command), log, max_seconds, env)
        if code is None:
            return result("FAIL", "vector generation timed out", "timeout", log)
        if code != 0:
            return result("FAIL", f"vector generation exited with {code}", "generate", log)

    # Compile, once per testbench
    kind, reason, binary, log = compiler.get(test, sources)
    if kind != "pass":
        return result("FAIL", reason, kind, log)

    # Run and judge the log
    say(f"{test.name}: running seed {seed}")
    log = os.path.join(out, "run.log")
    command = [binary, f"+seed={seed}", f"+out={out}", "+verilator+rand+reset+2",
               f"+verilator+seed+{seed}"] + test.plusargs
    if coverage:
        command.append(f"+verilator+coverage+file+{os.path.join(out, 'coverage.dat')}")
    code, _ = run_logged(command, log, max_seconds)
    with open(log, errors="replace") as handle:
        lines = handle.read().splitlines()
    if code is None:
        return result("FAIL", f"timeout after {max_seconds} s", "timeout", log)
    bad = [line for line in lines if any(word in line for word in BAD_WORDS)]
    if code < 0:
        return result("FAIL", f"killed by signal {-code}: {bad[0] if bad else 'no message'}",
                      "crash", log)
    if code != 0:
        return result("FAIL", f"exit code {code}: {bad[0] if bad else 'no message'}", "fail",
                      log)
    if bad:
        return result("FAIL", bad[0].strip(), "fail", log)
    if not any(line.startswith("PASS") for line in lines):
        return result("FAIL", "no PASS line", "fail", log)
    return result("PASS", "", "pass", log)


def schedule(groups, parallel, compiler, args, say):
    """Run compiles and tests on the slots, yield (test, result) as each test ends."""
    # Compiles go first, the testbench with the most tests leading, so the long top-level
    # compile starts at once. A test holds no slot while it waits for its compile, and the
    # ready tests start longest time limit first.
    compiles = sorted(groups, key=lambda key: (-len(groups[key]), key))
    ready = []
    running = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=parallel) as pool:
        while compiles or ready or running:
            # Fill the free slots
            while len(running) < parallel and (compiles or ready):
                if compiles:
                    key = compiles.pop(0)
                    first = groups[key][0]
                    sources = test_sources(first, args.build)
                    if all(os.path.exists(path) for path in sources):
                        running[pool.submit(compiler.get, first, sources)] = (key, None)
                    else:
                        ready.extend(groups[key])
                else:
                    ready.sort(key=lambda test: (-test.max_seconds, test.name))
                    test = ready.pop(0)
                    future = pool.submit(run_test, test, args.build, args.seed, args.out,
                                         compiler, say, args.coverage)
                    running[future] = (None, test)

            # Wait for one to end
            done, _ = concurrent.futures.wait(running,
                                              return_when=concurrent.futures.FIRST_COMPLETED)
            for future in done:
                key, test = running.pop(future)
                if test is None:
                    future.result()
                    ready.extend(groups[key])
                else:
                    yield test, future.result()


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="large", choices=sorted(BUILD_SIZES))
    parser.add_argument("--test", default="all")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", default="build")
    parser.add_argument("--parallel", type=int, default=0,
                        help="tests run at once, default half the cores")
    parser.add_argument("--jobs", type=int, default=0,
                        help="jobs of one compile, default the cores shared out")
    parser.add_argument("--json", help="write the results to this file")
    parser.add_argument("--coverage", action="store_true",
                        help="compile with line and cover-point coverage, each test writes "
                             "coverage.dat")
    args = parser.parse_args()

    cores = os.cpu_count() or 1
    parallel = args.parallel or max(1, cores // 2)

    tests, errors = read_registry()
    known = read_known_failures()
    for error in errors:
        print(f"FAIL registry: {error}")

    # Pick the tests of this build
    if args.test == "all":
        chosen = [test for test in tests.values() if args.build in test.builds]
        missing = []
    else:
        chosen = []
        missing = []
        for name in args.test.split(","):
            if name not in tests:
                missing.append(name)
            elif args.build not in tests[name].builds:
                print(f"FAIL {name}: not registered for the {args.build} build")
                missing.append(name)
            else:
                chosen.append(tests[name])
    if not chosen and not missing and not errors:
        print(f"FAIL: no tests registered for the {args.build} build")
        return 1

    print(f"running {len(chosen)} tests, build {args.build}, seed {args.seed}, "
          f"{parallel} at a time{', with coverage' if args.coverage else ''}")

    say_lock = threading.Lock()

    def say(text):
        with say_lock:
            print(text, flush=True)

    results = {name: ("FAIL", "test not registered", 0.0, None, "missing") for name in missing}
    # Drop a test's parameter that the build already sets, so that the test shares the build's model
    defaults = {f"-GS={BUILD_SIZES[args.build]}", f"-GSTEPS={BUILD_STEPS[args.build]}"}
    groups = {}
    for test in chosen:
        test.params = tuple(param for param in test.params if param not in defaults)
        groups.setdefault((test.top, test.filelist, test.params), []).append(test)
    compile_jobs = args.jobs or max(2, cores // 2)
    compiler = CompileCache(args.out, args.build, compile_jobs, say, args.coverage)
    shown = set()
    for test, (verdict, reason, seconds, log, kind) in schedule(groups, parallel, compiler,
                                                                 args, say):
        # A known failure is expected to run and fail its checks. A compile error, a time-out, a crash or
        # missing vectors mean that it did not run, and they fail the run as for any other test.
        if test.name in known and (verdict == "PASS" or kind == "fail"):
            verdict = "XFAIL" if verdict == "FAIL" else "XPASS"
        results[test.name] = (verdict, reason, seconds, log, kind)
        say(f"{test.name}: {verdict} {reason}".rstrip())
        if verdict in ("FAIL", "XFAIL") and log and log not in shown and os.path.exists(log):
            shown.add(log)
            say(tail(log))

    # Summary
    print()
    print(f"{'test':<32} {'result':<6} {'seconds':>8}  note")
    for name in sorted(results):
        verdict, reason, seconds, *_ = results[name]
        print(f"{name:<32} {verdict:<6} {seconds:>8.1f}  {reason}")
    counts = {}
    for verdict, *_ in results.values():
        counts[verdict] = counts.get(verdict, 0) + 1
    print(", ".join(f"{count} {verdict}" for verdict, count in sorted(counts.items())))

    if args.json:
        with open(args.json, "w") as handle:
            json.dump({name: {"verdict": verdict, "reason": reason, "seconds": round(seconds, 1),
                              "kind": kind}
                       for name, (verdict, reason, seconds, _, kind) in results.items()},
                      handle, indent=1)

    failed = counts.get("FAIL", 0) > 0 or bool(errors)
    print(f"{'FAIL' if failed else 'PASS'}: make test BUILD={args.build} TEST={args.test} "
          f"SEED={args.seed}")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
