#!/usr/bin/env python3
"""Run the registered tests under the simulator and Verilator."""

import argparse
import concurrent.futures
import fcntl
import hashlib
import importlib.util
import json
import os
import pathlib
import runpy
import shlex
import shutil
import stat
import subprocess
import sys
import threading
import time
import traceback

ROOT = pathlib.Path(__file__).resolve().parent.parent
TESTS = ROOT / "dv" / "tests.list"
KNOWN = ROOT / "dv" / "known_issues.list"
SIMULATORS = {
    "sim": ROOT / "tools" / "sim.sh",
    "verilator": ROOT / "dv" / "verilate.sh",
}
VECTOR_CACHE = ROOT / "build" / "vectors"
CACHE_FORMAT = 1
# Writers that read the row's name from their output path, and so never share vectors
ROW_NAMED_WRITERS = ("dv/model/throughput_vectors.py",)
SYSTEM_FOLDERS = ("/proc/", "/sys/", "/dev/")
# Benches whose Verilator runs last about a second, where the C++ compiler's optimization
# costs more time than it saves, so their models are compiled unoptimized
QUICK_BENCHES = ("tb_regs", "tb_tim_agc", "tb_eq", "tb_sbuf", "tb_fmt", "tb_dfe", "tb_cdc",
                 "tb_wr", "tb_ram_map", "tb_axis_loop")
CHILD_EVENTS = ("subprocess.Popen", "os.exec", "os.posix_spawn", "os.spawn", "os.system",
                "os.startfile")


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


# Processor seconds of each finished command, by its log
CPU_SECONDS = {}


def usable_cores():
    # Count the cores this process may run on, which taskset or a container can narrow
    try:
        return len(os.sched_getaffinity(0))
    except (AttributeError, OSError):
        return os.cpu_count() or 2


def run(cmd, log, timeout, cwd=ROOT, env=None):
    # Run one command into its log, never leaving a hung child behind
    start = time.time()
    expired = threading.Event()
    with open(log, "w") as out:
        proc = subprocess.Popen(cmd, cwd=cwd, stdout=out, stderr=subprocess.STDOUT, env=env)

        def expire():
            expired.set()
            proc.kill()

        timer = threading.Timer(timeout, expire)
        timer.start()
        try:
            _, status, usage = os.wait4(proc.pid, 0)
        finally:
            timer.cancel()
        proc.returncode = os.waitstatus_to_exitcode(status)
        CPU_SECONDS[str(log)] = usage.ru_utime + usage.ru_stime
        code = proc.returncode
        if expired.is_set():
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
                       COVERAGE="1" if coverage else "0",
                       VERILATOR_OPT_FAST="-O0" if top in QUICK_BENCHES else "-O1")
            code, secs = run(["bash", str(SIMULATORS["verilator"]), str(folder), top, str(seed),
                              str(filelist)], log, timeout, env=env)
            print(f"BUILD {key:24s} {'verilator':10s} {secs:7.1f} s, "
                  f"{CPU_SECONDS.get(str(log), 0.0):7.1f} s of CPU" +
                  ("" if code == 0 else f"  exit {code}"), flush=True)
            BUILD_RESULTS[key] = (code == 0, folder / "obj", log)
    return BUILD_RESULTS[key]


# Vector cache. A writer's vector folder is kept under a key of the writer's sources, beside
# the list of every file and environment variable that the writer read, and a later row of
# the same writer takes it while all of them read the same. Every writer is given only its
# output folder, so its rows share one folder, written once in a path that names no row. A
# writer that reads the row's name from that path must be listed in ROW_NAMED_WRITERS, whose
# rows are keyed by their name as well and never share a folder.

def write_vectors(record, writer, args):
    """Run one vector writer in this process and log what it reads into the record file."""
    # Write through a raw descriptor, which forked workers inherit and which raises no event
    fd = os.open(record, os.O_WRONLY | os.O_CREAT | os.O_TRUNC | os.O_APPEND)

    def note(kind, value):
        os.write(fd, (json.dumps([kind, value]) + "\n").encode())

    def audit(event, event_args):
        if event == "open":
            path, _, flags = event_args
            if isinstance(path, (str, bytes)) and (flags is None or
                                                   flags & os.O_ACCMODE != os.O_WRONLY):
                note("open", os.path.abspath(os.fsdecode(path)))
        elif event in CHILD_EVENTS:
            note("unkeyed", f"the writer started another program ({event})")

    class Environ(type(os.environ)):
        def __getitem__(self, key):
            note("env", key)
            return super().__getitem__(key)

        def __iter__(self):
            note("unkeyed", "the writer listed the whole environment")
            return super().__iter__()

    os.environ.__class__ = Environ
    sys.addaudithook(audit)
    sys.argv = [writer] + args
    sys.path[0] = str(pathlib.Path(writer).resolve().parent)
    try:
        runpy.run_path(writer, run_name="__main__")
        code = 0
    except SystemExit as stop:
        code = stop.code
        if code is not None and not isinstance(code, int):
            print(code, file=sys.stderr)
            code = 1
    except BaseException:
        traceback.print_exc()
        code = 1

    # A worker started from a fresh interpreter reads files that this log never sees
    for module in ("multiprocessing.popen_spawn_posix", "multiprocessing.popen_forkserver"):
        if module in sys.modules:
            note("unkeyed", f"the writer started workers through {module}")
    note("exit", code or 0)
    sys.stdout.flush()
    sys.stderr.flush()
    os._exit(code or 0)


def digest(path):
    hasher = hashlib.sha256()
    with open(path, "rb") as data:
        for block in iter(lambda: data.read(1 << 20), b""):
            hasher.update(block)
    return hasher.hexdigest()


def writer_key(name, writer):
    # Key on the row, the writer, the interpreter and every source beside the writer
    hasher = hashlib.sha256()
    hasher.update(json.dumps([CACHE_FORMAT, name, os.path.relpath(writer, ROOT),
                              sys.version]).encode())
    for path in sorted(writer.parent.rglob("*.py")):
        if "__pycache__" not in path.parts:
            hasher.update(f"{path.relative_to(writer.parent)} {digest(path)}\n".encode())
    return hasher.hexdigest()[:32]


def input_state(path):
    """How one input stands now: a digest inside the tree, size and time outside it."""
    inside = path.is_relative_to(ROOT)
    try:
        info = path.stat()
    except FileNotFoundError:
        return None
    if not stat.S_ISREG(info.st_mode):
        return "not a file"
    if inside:
        return digest(path)
    return f"{info.st_size} {info.st_mtime_ns}"


def read_record(record, out):
    """The inputs named in a writer's record, or None when they cannot all be known."""
    opened = set()
    env = set()
    finished = False
    for line in record.read_text().splitlines():
        try:
            kind, value = json.loads(line)
        except ValueError:
            return None, f"unreadable record line {line!r}"
        if kind == "unkeyed":
            return None, value
        if kind == "exit":
            finished = True
        elif kind == "env":
            env.add(value)
        elif kind == "open":
            if value.endswith(".pyc"):
                try:
                    value = importlib.util.source_from_cache(value)
                except ValueError:
                    pass
            opened.add(value)
    if not finished:
        return None, "the writer's record has no end"
    files = {}
    for name in sorted(opened):
        path = pathlib.Path(name)
        if name.startswith(SYSTEM_FOLDERS) or path.is_relative_to(out) or path.is_dir():
            continue
        key = os.path.relpath(path, ROOT) if path.is_relative_to(ROOT) else name
        files[key] = input_state(path)
    environ = {name: os.environ.get(name) for name in sorted(env)}
    return {"files": files, "environ": environ}, ""


def link_or_copy(source, target):
    # Link the vector files instead of copying them, to avoid holding every folder twice. No
    # testbench writes into its vector folder, and the digests catch a file changed in place.
    try:
        os.link(source, target)
    except OSError:
        shutil.copy2(source, target)


def folder_listing(folder):
    return {str(p.relative_to(folder)): digest(p) for p in sorted(folder.rglob("*")) if p.is_file()}


def check_entry(entry):
    """Why a cache entry may not be used, or an empty string when it may."""
    manifest = entry / "manifest.json"
    if not manifest.is_file():
        return "no entry"
    try:
        data = json.loads(manifest.read_text())
        if data.get("format") != CACHE_FORMAT:
            return "entry of another format"
        for name, state in data["inputs"]["files"].items():
            path = pathlib.Path(name)
            if not path.is_absolute():
                path = ROOT / path
            if input_state(path) != state:
                return f"input {name} changed"
        for name, value in data["inputs"]["environ"].items():
            if os.environ.get(name) != value:
                return f"environment variable {name} changed"
        if folder_listing(entry / "vec") != data["outputs"]:
            return "the stored vectors differ from their digests"
    except (OSError, ValueError, KeyError, TypeError, AttributeError) as error:
        return f"unreadable entry ({error})"
    return ""


def store_entry(cache, key, name, writer, vec, written, inputs):
    # Fill a staging folder and rename it, so that an entry is whole or absent
    staging = cache / f"{key}.new"
    entry = cache / key
    try:
        shutil.rmtree(staging, ignore_errors=True)
        shutil.copytree(vec, staging / "vec", copy_function=link_or_copy)
        (staging / "prep.log").write_text(written)
        manifest = {"format": CACHE_FORMAT, "writer": os.path.relpath(writer, ROOT),
                    "written_for": name, "inputs": inputs,
                    "outputs": folder_listing(staging / "vec")}
        (staging / "manifest.json").write_text(json.dumps(manifest, indent=1))
        shutil.rmtree(entry, ignore_errors=True)
        staging.rename(entry)
    except OSError as error:
        return f"vectors not kept in the cache: {error}"
    return f"vectors kept as cache entry {key}"


def prepare_vectors(name, writer, vec, log, timeout, cache):
    """Write a row's vectors, or copy them from the cache when every input is unchanged."""
    start = time.time()
    if cache is None:
        shutil.rmtree(vec, ignore_errors=True)
        vec.mkdir(parents=True)
        return run([sys.executable, str(writer), str(vec)], log, timeout)

    # Hold the key's lock, so that runs of one row wait for a single run of the writer. The rows
    # of a writer that does not read its row's name share one entry.
    cache.mkdir(parents=True, exist_ok=True)
    shared = os.path.relpath(writer, ROOT) not in ROW_NAMED_WRITERS
    key = writer_key(None if shared else name, writer)
    entry = cache / key
    failed = cache / f"{key}.failed"
    with open(cache / f"{key}.lock", "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)

        # Fail at once when the writer failed for another run of this row while this one
        # waited, to avoid running a hung writer to its time limit once for every run
        if failed.exists() and failed.stat().st_mtime >= start:
            log.write_text(f"runner: {failed.read_text(errors='replace')}")
            return "failed for another run", time.time() - start
        why = check_entry(entry)
        shutil.rmtree(vec, ignore_errors=True)
        if not why:
            try:
                shutil.copytree(entry / "vec", vec, copy_function=link_or_copy)
                manifest = json.loads((entry / "manifest.json").read_text())
                text = (entry / "prep.log").read_text(errors="replace")
                if folder_listing(vec) != manifest["outputs"]:
                    why = "the copy differs from the digests"
            except (OSError, ValueError, KeyError) as error:
                why = f"unreadable entry ({error})"
            if not why:
                log.write_text(f"runner: vectors of {os.path.relpath(writer, ROOT)} taken from "
                               f"cache entry {key} of {manifest['written_for']}, every input "
                               f"unchanged\n{text}")
                return 0, time.time() - start
            shutil.rmtree(vec, ignore_errors=True)

        # Run the writer and keep its folder for the next row with the same inputs. A shared
        # writer writes into a folder of the cache, whose path names no row.
        target = cache / f"{key}.out" / "vec" if shared else vec
        shutil.rmtree(target, ignore_errors=True)
        target.mkdir(parents=True)
        record = log.with_suffix(".reads")
        code, _ = run([sys.executable, str(ROOT / "dv" / "run_tests.py"), "--write-vectors",
                       str(record), str(writer), str(target)], log, timeout)
        written = log.read_text(errors="replace")
        notes = [f"cache entry {key} not used: {why}"]
        if code != 0:
            failed.write_text(f"the writer {os.path.relpath(writer, ROOT)} failed for another "
                              f"run of {name} with exit {code}, see "
                              f"{os.path.relpath(log, ROOT)}\n")
        else:
            failed.unlink(missing_ok=True)
            inputs, why = read_record(record, target) if record.exists() else (None, "no record")
            if inputs is None:
                notes.append(f"vectors not kept in the cache: {why}")
            else:
                notes.append(store_entry(cache, key, name, writer, target, written, inputs))
        if shared:
            vec.mkdir(parents=True, exist_ok=True)
            shutil.copytree(target, vec, copy_function=link_or_copy, dirs_exist_ok=True)
            shutil.rmtree(target.parent, ignore_errors=True)
        with open(log, "a") as out:
            out.writelines(f"runner: {note}\n" for note in notes)
    return code, time.time() - start


class SimCache:
    """Compiled designs of the simulator, one folder for each bench with more than one run.

    The first run of a bench compiles into a folder of its own and, when it passes, leaves it
    as the bench's folder. Every later run gets a copy, because the simulator rewrites the
    folder it is given. The simulator compiles only the code that a run reaches, so a later
    passing run whose folder has grown leaves its folder in place of the bench's. The bench's
    folder goes when its last run ends.
    """

    def __init__(self, build, runs):
        self.root = build / "sim_cache"
        self.runs = dict(runs)
        self.left = dict(runs)
        self.lock = threading.Lock()

    def take(self, key, private):
        if key is None or self.runs.get(key, 0) < 2:
            return None
        with self.lock:
            shutil.rmtree(private, ignore_errors=True)
            master = self.root / key
            if master.is_dir():
                shutil.copytree(master, private)
            else:
                private.mkdir(parents=True)
        return private

    def give_back(self, key, private, passed):
        with self.lock:
            self.left[key] -= 1
            master = self.root / key
            if passed and folder_size(private) > folder_size(master):
                self.root.mkdir(parents=True, exist_ok=True)
                shutil.rmtree(master, ignore_errors=True)
                private.rename(master)
            else:
                shutil.rmtree(private, ignore_errors=True)
            if self.left[key] <= 0:
                shutil.rmtree(master, ignore_errors=True)


def folder_size(folder):
    return sum(p.stat().st_size for p in folder.rglob("*") if p.is_file()) if folder.is_dir() else -1


def bench_key(row, name):
    # Name a row's bench as top and file list, or None for a script or a random start
    if not row or row[0] == "script":
        return None
    top, filelist = f"tb_{name}", f"tb_{name}.f"
    for word in row[1:]:
        if word.startswith("top="):
            top = word[4:]
        elif word.startswith("list="):
            filelist = word[5:]
        elif word.startswith("random="):
            return None
    return f"{top}__{pathlib.Path(filelist).stem}"


def run_one(name, row, sims, build, seed, timeout, coverage, cache, sim_cache=None):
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
        code, secs = prepare_vectors(name, ROOT / kind, vec, log, timeout, cache)
        print(f"VEC   {name:24s} {'vectors':10s} {secs:7.1f} s, "
              f"{CPU_SECONDS.get(str(log), 0.0):7.1f} s of CPU", flush=True)
        if code != 0:
            why = f"prep exit {code}" if code != "failed for another run" else f"prep {code}"
            for sim in sims:
                results.append((name, sim, False, secs, why, log))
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
        compiled = None
        if random_module and sim == "sim":
            env = dict(os.environ, RANDOM_STATE_MODULE=random_module)
        elif sim == "sim" and sim_cache is not None:
            compiled = sim_cache.take(bench_key(row, name), test_dir / "sim_cache")
            if compiled is not None:
                env = dict(os.environ, SIM_CACHE=str(compiled))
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
        if compiled is not None:
            sim_cache.give_back(bench_key(row, name), compiled, ok)
        results.append((name, sim, ok, secs, why, log))
    return results


# Rows that take longest, so that the pool starts them first and no long row is left running
# alone at the end. The servo top-level writers run the closed-loop model of both builds, which
# costs several minutes of processor time a row.
HEAVY_WRITERS = ("srv_top_",)
HEAVY_BENCHES = ("tb_top", "tb_throughput", "tb_loopback", "tb_corner")


def expected_weight(row):
    if not row:
        return 0
    if row[0] == "script":
        return len(HEAVY_BENCHES)
    weight = 0
    for word in row[1:]:
        if word.startswith("top=") and word[4:] in HEAVY_BENCHES:
            weight = len(HEAVY_BENCHES) - HEAVY_BENCHES.index(word[4:]) + 1
    if pathlib.Path(row[0]).name.startswith(HEAVY_WRITERS):
        weight += len(HEAVY_BENCHES) + 1
    return weight


def main():
    if sys.argv[1:2] == ["--write-vectors"]:
        write_vectors(sys.argv[2], sys.argv[3], sys.argv[4:])
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--only", nargs="*", default=None, help="test names")
    parser.add_argument("--sim", choices=["both", "sim", "verilator"], default="both")
    parser.add_argument("--build", default=str(ROOT / "build" / "test"))
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--jobs", type=int, default=usable_cores())
    parser.add_argument("--timeout", type=int, default=1200)
    parser.add_argument("--coverage", action="store_true",
                        help="build Verilator with line and branch coverage, each run writing "
                             "coverage.dat into its own folder")
    parser.add_argument("--vector-cache", default=str(VECTOR_CACHE),
                        help="folder of written vectors shared between runs")
    parser.add_argument("--no-vector-cache", action="store_true",
                        help="run the writer of every row without the cache")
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
        os.environ.setdefault("VERILATOR_JOBS", str(max(1, usable_cores() // args.jobs + 1)))
    build = pathlib.Path(args.build).resolve()
    build.mkdir(parents=True, exist_ok=True)
    cache = None if args.no_vector_cache else pathlib.Path(args.vector_cache).resolve()

    print(f"runner: {len(tests)} tests, simulators {', '.join(sims)}, seed {args.seed}, "
          f"{args.jobs} jobs" + (", Verilator coverage on" if args.coverage else ""), flush=True)
    passed = failed = known_failed = 0
    report = []
    # Keep the simulator's compiled design for every bench with more than one run
    sim_cache = None
    if "sim" in sims:
        runs = {}
        for n in tests:
            key = bench_key(tests[n], n)
            if key is not None:
                runs[key] = runs.get(key, 0) + 1
        shutil.rmtree(build / "sim_cache", ignore_errors=True)
        sim_cache = SimCache(build, runs)
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(run_one, n, tests[n], sims, build, args.seed, args.timeout,
                               args.coverage, cache, sim_cache)
                   for n in sorted(tests, key=lambda n: -expected_weight(tests[n]))]
        for future in concurrent.futures.as_completed(futures):
            for name, sim, ok, secs, why, log in future.result():
                rel = os.path.relpath(log, ROOT)
                cpu = CPU_SECONDS.get(str(log), 0.0)
                if ok:
                    passed += 1
                    note = " (listed as a known issue, now passes)" if name in known else ""
                    print(f"PASS  {name:24s} {sim:10s} {secs:7.1f} s, {cpu:7.1f} s of CPU{note}",
                          flush=True)
                elif name in known:
                    known_failed += 1
                    print(f"KNOWN {name:24s} {sim:10s} {secs:7.1f} s, {cpu:7.1f} s of CPU  {why}; "
                          f"{known[name]}", flush=True)
                else:
                    failed += 1
                    print(f"FAIL  {name:24s} {sim:10s} {secs:7.1f} s, {cpu:7.1f} s of CPU  {why}; "
                          f"log {rel}", flush=True)
                    report.append(log)

    if sim_cache is not None:
        shutil.rmtree(sim_cache.root, ignore_errors=True)
    for log in report:
        print(f"---- tail of {os.path.relpath(log, ROOT)}")
        lines = pathlib.Path(log).read_text(errors="replace").splitlines()
        print("\n".join(lines[-15:]))
    print(f"known issues: {known_failed} failing runs of listed tests")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
