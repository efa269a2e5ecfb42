#!/usr/bin/env python3
"""Apply each mutant of the table to a copy of the RTL and run the test that should catch it.

These are deliberate test bugs. Each one is applied to a copy under the build
folder, never to the product. A mutant is killed when its test runs and fails
(a failed check, an assertion or the testbench's cycle watchdog). A build error
or a wall-clock time-out is not a kill. A survivor listed in equivalent.list,
which dv/mutants/prove_equivalent.py proved equal to the original, is reported
as EQUIVALENT and does not fail the run.
"""

import argparse
import concurrent.futures
import os
import pathlib
import shutil
import subprocess
import sys
import threading
import time

ROOT = pathlib.Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
WAIVED = ROOT / "dv" / "mutants" / "waived.list"
EQUIVALENT = ROOT / "dv" / "mutants" / "equivalent.list"
EQY = ROOT / "dv" / "mutants" / "eqy"
SBY = ROOT / "dv" / "mutants" / "sby"


def load_rows():
    lines = TABLE.read_text().splitlines()
    keys = lines[0].split("\t")
    return [dict(zip(keys, line.split("\t"))) for line in lines[1:] if line.strip()]


def load_list(path):
    entries = {}
    if path.exists():
        for line in path.read_text().splitlines():
            if line.strip() and not line.startswith("#"):
                key, _, reason = line.partition(" ")
                entries[key] = reason.strip()
    return entries


def load_waived():
    return load_list(WAIVED)


def apply(row, copy):
    # Replace the recorded line, which must still read as drawn
    path = copy / row["file"]
    text = path.read_text().splitlines(keepends=True)
    index = int(row["line"]) - 1
    if index >= len(text) or text[index].strip() != row["old"]:
        matches = [i for i, t in enumerate(text) if t.strip() == row["old"]]
        if len(matches) != 1:
            return False
        index = matches[0]
    indent = text[index][:len(text[index]) - len(text[index].lstrip())]
    text[index] = indent + row["new"] + "\n"
    path.write_text("".join(text))
    return True


def run_one(row, build, timeout, cache):
    start = time.time()
    verdict, why = judge_row(row, build, timeout, cache)
    return row, verdict, why, time.time() - start


def judge_row(row, build, timeout, cache):
    copy = build / row["id"]
    if copy.exists():
        shutil.rmtree(copy)
    copy.mkdir(parents=True)
    for folder in ("rtl", "dv", "tools"):
        shutil.copytree(ROOT / folder, copy / folder, ignore=shutil.ignore_patterns("mutants"))
    if not apply(row, copy):
        return "gone", "the drawn line is no longer in the file"

    # Take the vectors from the cache that make test fills, which checks every input of the
    # writer in the copy before it hands over a folder
    log = copy / "run.log"
    cmd = [sys.executable, "dv/run_tests.py", "--only", row["test"], "--sim", "sim",
           "--build", str(copy / "build"), "--jobs", "1", "--timeout", str(timeout),
           "--vector-cache", str(cache)]
    with open(log, "w") as out:
        subprocess.run(cmd, cwd=copy, stdout=out, stderr=subprocess.STDOUT)
    sim_log = copy / "build" / row["test"] / "sim.log"
    text = sim_log.read_text(errors="replace") if sim_log.exists() else ""
    runner = log.read_text(errors="replace")
    if "wall-clock limit" in text:
        return "timeout", "wall-clock time-out, not a kill"
    ran = any(line.startswith(("tb_", "TEST")) for line in text.splitlines())
    if not ran:
        return "no-build", "did not build or run, not a kill"
    if "PASS " in runner and "TEST PASSED" in text:
        return "survived", "its test passed"
    return "killed", "its test failed"


def start_proofs(jobs, threads, timeout, ids):
    """Start the equivalence proofs beside the rows and echo their lines as they come."""
    cmd = [sys.executable, str(ROOT / "dv" / "mutants" / "prove_equivalent.py"),
           "--jobs", str(jobs), "--threads", str(threads), "--timeout", str(timeout)]
    if ids is not None:
        cmd += ["--ids"] + ids
    proc = subprocess.Popen(cmd, cwd=ROOT, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                            text=True, env=dict(os.environ, TMPDIR="/tmp"))

    def echo():
        for line in proc.stdout:
            print(f"proofs: {line.rstrip()}", flush=True)

    reader = threading.Thread(target=echo)
    reader.start()
    return proc, reader


def report(row, verdict, why, secs):
    print(f"{verdict.upper():10s} {row['id']} {row['file']}:{row['line']} "
          f"{row['operator']} ({row['test']}, {secs:.0f} s): {why}", flush=True)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--tests", nargs="*", help="only the mutants of these tests")
    parser.add_argument("--ids", nargs="*", help="only these mutants")
    parser.add_argument("--build", default=str(ROOT / "build" / "mutants"))
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("--vector-cache", default=str(ROOT / "build" / "vectors"),
                        help="folder of written vectors shared with make test")
    parser.add_argument("--prove", action="store_true",
                        help="run dv/mutants/prove_equivalent.py beside the rows, and fail "
                             "unless every proof passes")
    parser.add_argument("--prove-jobs", type=int, default=5)
    parser.add_argument("--prove-threads", type=int, default=4)
    parser.add_argument("--prove-timeout", type=int, default=2400)
    args = parser.parse_args()

    rows = load_rows()
    if args.tests is not None:
        rows = [r for r in rows if r["test"] in args.tests]
    if args.ids is not None:
        rows = [r for r in rows if r["id"] in args.ids]
    if not rows:
        print("mutants: no rows selected")
        return 1
    waived = load_waived()
    build = pathlib.Path(args.build).resolve()
    build.mkdir(parents=True, exist_ok=True)
    cache = pathlib.Path(args.vector_cache).resolve()
    print(f"mutants: {len(rows)} deliberate test bugs, each on a copy of the RTL, "
          f"{args.jobs} at a time", flush=True)

    # Prove only the selected rows' mutants when rows were picked by test or id
    proofs = None
    if args.prove:
        ids = None
        if args.tests is not None or args.ids is not None:
            ids = [r["id"] for r in rows if (EQY / f"{r['id']}.eqy").exists()
                   or (SBY / f"{r['id']}.sby").exists()]
        if ids == []:
            print("mutants: none of the selected rows has a proof", flush=True)
        else:
            proofs = start_proofs(args.prove_jobs, args.prove_threads, args.prove_timeout, ids)
    results = []
    try:
        with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
            futures = [pool.submit(run_one, r, build, args.timeout, cache) for r in rows]
            for future in concurrent.futures.as_completed(futures):
                row, verdict, why, secs = future.result()
                results.append((row, verdict, why, secs))
                if verdict != "survived":
                    report(row, verdict, why, secs)
    except BaseException:
        if proofs is not None:
            proofs[0].terminate()
            proofs[0].wait()
        raise

    # Read the proved list only now, so that it may change while the tests run
    equivalent = load_list(EQUIVALENT)
    for index, (row, verdict, why, secs) in enumerate(results):
        if verdict == "survived":
            if row["id"] in equivalent:
                verdict = "equivalent"
                why = f"its test passed, proved equal: {equivalent[row['id']]}"
            report(row, verdict, why, secs)
        results[index] = (row, verdict)
    # A waiver covers a survivor only, so that a waived row that cannot run still fails
    bad = [(r, v) for r, v in results if v not in ("killed", "equivalent")
           and not (v == "survived" and r["id"] in waived)]
    for row, verdict in results:
        if verdict == "survived" and row["id"] in waived:
            print(f"mutants: {row['id']} {verdict}, waived: {waived[row['id']]}")
    killed = sum(1 for _, v in results if v == "killed")
    proved = sum(1 for _, v in results if v == "equivalent")
    print(f"mutants: {killed} killed and {proved} proved equivalent of {len(results)}")
    passed, failed = len(results) - len(bad), len(bad)

    # Wait for the proofs, which count as one more check
    if proofs is not None:
        proc, reader = proofs
        code = proc.wait()
        reader.join()
        print(f"mutants: the equivalence proofs {'passed' if code == 0 else 'failed'} "
              f"(exit {code})", flush=True)
        passed, failed = passed + (code == 0), failed + (code != 0)
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
