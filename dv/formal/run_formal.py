#!/usr/bin/env python3
"""Run every SymbiYosys proof under dv/formal and summarize the results."""

import argparse
import concurrent.futures
import os
import re
import shutil
import signal
import subprocess
import sys
import threading
import time
from pathlib import Path

FORMAL_DIR = Path("dv/formal")
BUILD_DIR = Path("build/formal")
KNOWN = Path("dv/known_issues.list")

STATUS_WORDS = {
    "PASS": "PASS",
    "FAIL": "FAIL",
    "UNKNOWN": "UNDECIDED",
    "TIMEOUT": "UNDECIDED",
    "ERROR": "ERROR",
}

# Proofs still running, stopped if the runner is stopped
RUNNING = set()
RUNNING_LOCK = threading.Lock()


def read_known():
    """Tasks of the known-issues list, each with its reason."""
    known = {}
    if KNOWN.is_file():
        for line in KNOWN.read_text().splitlines():
            name, _, reason = line.strip().partition(" ")
            if name and not name.startswith(("-", "#")):
                known[name] = reason or "no reason given"
    return known


def read_sections(path):
    """Split an .sby file into its bracketed sections."""
    sections = {}
    name = None
    for line in path.read_text().splitlines():
        stripped = line.strip()
        if not stripped or stripped.startswith("#"):
            continue
        match = re.fullmatch(r"\[(\w+)(?:\s+[^\]]*)?\]", stripped)
        if match:
            name = match.group(1)
            sections.setdefault(name, [])
        elif name is not None:
            sections[name].append(stripped)
    return sections


def task_lines(lines, task):
    """Keep the lines of a section that apply to one task."""
    kept = []
    for line in lines:
        match = re.match(r"^([\w ]+):\s*(\S.*)$", line)
        if match:
            if task is not None and task in match.group(1).split():
                kept.append(match.group(2))
        else:
            kept.append(line)
    return kept


def list_proofs():
    """One entry per task of every .sby file."""
    proofs = []
    for sby in sorted(FORMAL_DIR.glob("*.sby")):
        sections = read_sections(sby)
        tasks = [line.split(":")[0].split()[0] for line in sections.get("tasks", [])]
        for task in tasks or [None]:
            options = task_lines(sections.get("options", []), task)
            engines = task_lines(sections.get("engines", []), task)
            mode = ""
            depth = ""
            for option in options:
                words = option.split()
                if words[0] == "mode":
                    mode = words[1]
                if words[0] == "depth":
                    depth = words[1]
            proofs.append({
                "name": sby.stem if task is None else f"{sby.stem}_{task}",
                "sby": sby,
                "task": task,
                "mode": mode,
                "depth": depth,
                "engine": "; ".join(engines) or "?",
            })
    return proofs


def count_assertions(workdir):
    """Assertions left in the model, so that an empty proof cannot pass."""
    design = workdir / "model" / "design.il"
    if not design.is_file():
        return 0
    return len(re.findall(r"^\s*cell \$(?:assert|check) ", design.read_text(), re.MULTILINE))


def stop(process):
    """Let sby stop its engines, then remove whatever is left."""
    try:
        os.killpg(process.pid, signal.SIGTERM)
        process.wait(timeout=30)
    except (ProcessLookupError, subprocess.TimeoutExpired):
        pass
    try:
        os.killpg(process.pid, signal.SIGKILL)
    except ProcessLookupError:
        pass


def run_proof(proof, env, time_limit):
    """Run one task of one .sby file in its own folder."""
    workdir = (BUILD_DIR / proof["name"]).resolve()
    if workdir.exists():
        shutil.rmtree(workdir)
    command = ["sby", "-f", "-d", str(workdir), proof["sby"].name]
    if proof["task"] is not None:
        command.append(proof["task"])
    start = time.monotonic()
    try:
        process = subprocess.Popen(
            command,
            cwd=FORMAL_DIR,
            env=env,
            stdout=subprocess.PIPE,
            stderr=subprocess.STDOUT,
            text=True,
            start_new_session=True,
        )
    except FileNotFoundError:
        output = "sby is not installed\n"
        status = "ERROR"
    else:
        with RUNNING_LOCK:
            RUNNING.add(process)
        try:
            output, _ = process.communicate(timeout=time_limit)
            match = re.search(r"DONE \((\w+), rc=(\d+)\)", output)
            status = STATUS_WORDS.get(match.group(1), "ERROR") if match else "ERROR"
            if status == "PASS" and process.returncode != 0:
                status = "ERROR"
            if status == "PASS" and count_assertions(workdir) == 0:
                output += "\nthe model holds no assertion\n"
                status = "ERROR"
        except subprocess.TimeoutExpired:
            stop(process)
            output, _ = process.communicate()
            output += f"\nstopped after {time_limit} s\n"
            status = "UNDECIDED"
        with RUNNING_LOCK:
            RUNNING.discard(process)
    (BUILD_DIR / f"{proof['name']}.log").write_text(output)
    proof["status"] = status
    proof["seconds"] = time.monotonic() - start
    return proof


def stop_all():
    with RUNNING_LOCK:
        processes = list(RUNNING)
    for process in processes:
        stop(process)


def expected_length(proof):
    # Start the bounded and cover tasks first, deepest first, because they run longest
    bounded = proof["mode"] in ("bmc", "cover")
    return (bounded, int(proof["depth"]) if proof["depth"].isdigit() else 0)


def describe(proof):
    if proof["mode"] == "bmc":
        return f"bounded, depth {proof['depth']}"
    if proof["mode"] == "prove":
        method = "pdr" if proof["engine"].startswith("abc") else "k-induction"
        return f"unbounded, {method}"
    if proof["mode"] == "cover":
        return f"cover, depth {proof['depth']}"
    return proof["mode"] or "?"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--only", nargs="+", metavar="NAME", help="run only these tasks")
    parser.add_argument("--jobs", type=int, default=len(os.sched_getaffinity(0)))
    parser.add_argument("--time-limit", type=int, default=600, metavar="SECONDS",
                        help="a task still running then is UNDECIDED")
    args = parser.parse_args()

    if not FORMAL_DIR.is_dir():
        print(f"run from the repository root, {FORMAL_DIR} is missing")
        print("0 passed, 1 failed")
        return 1
    proofs = list_proofs()
    if args.only:
        missing = set(args.only) - {proof["name"] for proof in proofs}
        if missing:
            print(f"no such task: {' '.join(sorted(missing))}")
            print("0 passed, 1 failed")
            return 1
        proofs = [proof for proof in proofs if proof["name"] in args.only]
    if not proofs:
        print(f"no .sby files in {FORMAL_DIR}")
        print("0 passed, 1 failed")
        return 1

    # Yosys's abc stalls under a long temporary path
    env = dict(os.environ)
    env["TMPDIR"] = "/tmp"
    env.setdefault("TERM", "xterm")
    BUILD_DIR.mkdir(parents=True, exist_ok=True)

    print(f"running {len(proofs)} proofs, {args.jobs} at a time", flush=True)
    finished = []
    pool = concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs)
    try:
        futures = [pool.submit(run_proof, proof, env, args.time_limit)
                   for proof in sorted(proofs, key=expected_length, reverse=True)]
        for future in concurrent.futures.as_completed(futures):
            proof = future.result()
            finished.append(proof)
            print(f"  {proof['name']}: {proof['status']} ({proof['seconds']:.0f} s)", flush=True)
    except BaseException:
        # Leave no solver behind, whatever stopped the runner
        pool.shutdown(wait=False, cancel_futures=True)
        stop_all()
        raise
    pool.shutdown()

    finished.sort(key=lambda proof: proof["name"])
    print()
    print(f"{'task':<22} {'engine':<18} {'kind':<24} result")
    for proof in finished:
        print(f"{proof['name']:<22} {proof['engine']:<18} {describe(proof):<24} {proof['status']}")
    # Report a listed task that does not pass as known, without failing the run
    known = read_known()
    listed = [proof for proof in finished if proof["status"] != "PASS" and proof["name"] in known]
    for proof in listed:
        print(f"KNOWN {proof['name']}: {proof['status']}; {known[proof['name']]}")
    for proof in finished:
        if proof["status"] == "PASS" and proof["name"] in known:
            print(f"note: {proof['name']} is listed as a known issue and now passes")
    passed = sum(1 for proof in finished if proof["status"] == "PASS")
    failed = len(finished) - passed - len(listed)
    print()
    print(f"known issues: {len(listed)} listed tasks did not pass")
    print(f"{passed} passed, {failed} failed", flush=True)
    return 1 if failed else 0


def on_signal(signum, frame):
    raise KeyboardInterrupt


if __name__ == "__main__":
    signal.signal(signal.SIGTERM, on_signal)
    try:
        sys.exit(main())
    except KeyboardInterrupt:
        print("stopped before every proof finished", flush=True)
        sys.exit(1)
