#!/usr/bin/env python3
"""Run the registered tests under the simulator and Verilator."""

import argparse
import concurrent.futures
import os
import pathlib
import shlex
import subprocess
import sys
import threading
import time

ROOT = pathlib.Path(__file__).resolve().parent.parent
TESTS = ROOT / "dv" / "tests.list"
KNOWN = ROOT / "dv" / "known_issues.list"
SIMULATORS = {
    "sim": ROOT / "tools" / "sim.sh",
    "verilator": ROOT / "dv" / "verilate.sh",
}


def read_list(path, plain=False):
    rows = []
    if not path.exists():
        return rows
    for line in path.read_text().splitlines():
        line = line.split("#", 1)[0].strip()
        if line:
            rows.append(line.split() if plain else shlex.split(line))
    return rows


def read_known():
    known = {}
    for row in read_list(KNOWN, plain=True):
        if row[0] != "-":
            known[row[0]] = " ".join(row[1:]) or "no reason given"
    return known


def run(cmd, log, timeout, cwd=ROOT, env=None):
    # Run one command into its log, never leaving a hung child behind
    start = time.time()
    with open(log, "w") as out:
        try:
            proc = subprocess.run(cmd, cwd=cwd, stdout=out, stderr=subprocess.STDOUT,
                                  timeout=timeout, env=env)
            code = proc.returncode
        except subprocess.TimeoutExpired:
            out.write(f"\nrunner: wall-clock limit of {timeout} s reached\n")
            code = "timeout"
    return code, time.time() - start


def judge_sim(log):
    text = pathlib.Path(log).read_text(errors="replace")
    if "TEST FAILED" in text:
        return False, "reported TEST FAILED"
    if "TEST PASSED" not in text:
        return False, "no TEST PASSED line"
    return True, ""


# One Verilator build per testbench top and file list, shared by every row that uses it
BUILD_LOCKS = {}
BUILD_RESULTS = {}
BUILD_LOCKS_GUARD = threading.Lock()


def verilator_build(build, top, filelist, seed, timeout, coverage):
    key = f"{top}__{filelist.stem}"
    with BUILD_LOCKS_GUARD:
        lock = BUILD_LOCKS.setdefault(key, threading.Lock())
    with lock:
        if key not in BUILD_RESULTS:
            folder = build / "verilator_builds" / key
            folder.mkdir(parents=True, exist_ok=True)
            log = folder / "build.log"
            env = dict(os.environ, VERILATOR_OBJ=str(folder / "obj"), VERILATOR_STEP="build",
                       COVERAGE="1" if coverage else "0")
            code, _ = run(["bash", str(SIMULATORS["verilator"]), str(folder), top, str(seed),
                           str(filelist)], log, timeout, env=env)
            BUILD_RESULTS[key] = (code == 0, folder / "obj", log)
    return BUILD_RESULTS[key]


def run_one(name, row, sims, build, seed, timeout, coverage):
    results = []
    test_dir = build / name
    test_dir.mkdir(parents=True, exist_ok=True)
    kind = row[0] if row else "-"

    # Run a script test
    if kind == "script":
        log = test_dir / "script.log"
        code, secs = run([sys.executable] + row[1:], log, timeout)
        ok = code == 0
        results.append((name, "script", ok, secs, "" if ok else f"exit {code}", log))
        return results

    # Prepare vectors once for both simulators
    vec = test_dir / "vec"
    vec.mkdir(exist_ok=True)
    if kind != "-":
        log = test_dir / "prep.log"
        code, secs = run([sys.executable, kind, str(vec)], log, timeout)
        if code != 0:
            for sim in sims:
                results.append((name, sim, False, secs, f"prep exit {code}", log))
            return results

    # Take an explicit top or file list given as top=NAME or list=FILE, and a random
    # start of the design's flops given as random=MODULE with its own seed=N
    top = f"tb_{name}"
    filelist = ROOT / "dv" / "tb" / f"tb_{name}.f"
    plusargs = [f"+vec={vec}"]
    random_module = None
    for word in row[1:]:
        if word.startswith("top="):
            top = word[4:]
        elif word.startswith("list="):
            filelist = ROOT / "dv" / "tb" / word[5:]
        elif word.startswith("random="):
            random_module = word[7:]
        elif word.startswith("seed="):
            seed = int(word[5:])
        else:
            plusargs.append(word)
    for sim in sims:
        log = test_dir / f"{sim}.log"
        if not filelist.exists():
            pathlib.Path(log).write_text(f"runner: missing file list {filelist.name}\n")
            results.append((name, sim, False, 0.0, "missing file list", log))
            continue
        cmd = ["bash", str(SIMULATORS[sim]), str(test_dir / sim), top, str(seed),
               str(filelist)] + plusargs
        env = None
        if random_module and sim == "sim":
            env = dict(os.environ, RANDOM_STATE_MODULE=random_module)
        if sim == "verilator":
            start = time.time()
            # Remove the coverage of an earlier run, so a run that ends early leaves none
            (test_dir / sim / "coverage.dat").unlink(missing_ok=True)
            built, obj, build_log = verilator_build(build, top, filelist, seed, timeout, coverage)
            if not built:
                pathlib.Path(log).write_text(f"runner: the Verilator build failed, see {build_log}\n")
                results.append((name, sim, False, time.time() - start, "build failed", log))
                continue
            env = dict(os.environ, VERILATOR_OBJ=str(obj), VERILATOR_STEP="run",
                       RANDOM_STATE="1" if random_module else "0")
        code, secs = run(cmd, log, timeout, env=env)
        ok, why = judge_sim(log)
        if code != 0:
            ok, why = False, f"exit {code}" + (f", {why}" if why else "")
        results.append((name, sim, ok, secs, why, log))
    return results


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--only", nargs="*", default=None, help="test names")
    parser.add_argument("--sim", choices=["both", "sim", "verilator"], default="both")
    parser.add_argument("--build", default=str(ROOT / "build" / "test"))
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--timeout", type=int, default=1200)
    parser.add_argument("--coverage", action="store_true",
                        help="build Verilator with line and branch coverage, each run writing "
                             "coverage.dat into its own folder")
    args = parser.parse_args()

    rows = read_list(TESTS)
    tests = {row[0]: row[1:] for row in rows}
    if args.only:
        missing = [n for n in args.only if n not in tests]
        if missing:
            print("runner: unknown tests:", " ".join(missing))
            return 2
        tests = {n: tests[n] for n in args.only}
    if not tests:
        print("runner: no tests registered")
        return 2
    known = read_known()
    sims = ["sim", "verilator"] if args.sim == "both" else [args.sim]
    # Share the cores between parallel Verilator builds
    if args.jobs > 1:
        os.environ.setdefault("VERILATOR_JOBS", str(max(1, (os.cpu_count() or 2) // args.jobs + 1)))
    build = pathlib.Path(args.build).resolve()
    build.mkdir(parents=True, exist_ok=True)

    print(f"runner: {len(tests)} tests, simulators {', '.join(sims)}, seed {args.seed}, "
          f"{args.jobs} jobs" + (", Verilator coverage on" if args.coverage else ""), flush=True)
    passed = failed = known_failed = 0
    report = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(run_one, n, r, sims, build, args.seed, args.timeout, args.coverage)
                   for n, r in tests.items()]
        for future in concurrent.futures.as_completed(futures):
            for name, sim, ok, secs, why, log in future.result():
                rel = os.path.relpath(log, ROOT)
                if ok:
                    passed += 1
                    note = " (listed as a known issue, now passes)" if name in known else ""
                    print(f"PASS  {name:24s} {sim:10s} {secs:7.1f} s{note}", flush=True)
                elif name in known:
                    known_failed += 1
                    print(f"KNOWN {name:24s} {sim:10s} {secs:7.1f} s  {why}; {known[name]}",
                          flush=True)
                else:
                    failed += 1
                    print(f"FAIL  {name:24s} {sim:10s} {secs:7.1f} s  {why}; log {rel}",
                          flush=True)
                    report.append(log)

    for log in report:
        print(f"---- tail of {os.path.relpath(log, ROOT)}")
        lines = pathlib.Path(log).read_text(errors="replace").splitlines()
        print("\n".join(lines[-15:]))
    print(f"known issues: {known_failed} failing runs of listed tests")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
