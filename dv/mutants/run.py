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
import pathlib
import shutil
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
WAIVED = ROOT / "dv" / "mutants" / "waived.list"
EQUIVALENT = ROOT / "dv" / "mutants" / "equivalent.list"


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


def run_one(row, build, timeout):
    copy = build / row["id"]
    if copy.exists():
        shutil.rmtree(copy)
    copy.mkdir(parents=True)
    for folder in ("rtl", "dv", "tools"):
        shutil.copytree(ROOT / folder, copy / folder, ignore=shutil.ignore_patterns("mutants"))
    if not apply(row, copy):
        return row, "gone", "the drawn line is no longer in the file"
    log = copy / "run.log"
    cmd = [sys.executable, "dv/run_tests.py", "--only", row["test"], "--sim", "sim",
           "--build", str(copy / "build"), "--jobs", "1", "--timeout", str(timeout)]
    with open(log, "w") as out:
        subprocess.run(cmd, cwd=copy, stdout=out, stderr=subprocess.STDOUT)
    sim_log = copy / "build" / row["test"] / "sim.log"
    text = sim_log.read_text(errors="replace") if sim_log.exists() else ""
    runner = log.read_text(errors="replace")
    if "wall-clock limit" in text:
        return row, "timeout", "wall-clock time-out, not a kill"
    ran = any(line.startswith(("tb_", "TEST")) for line in text.splitlines())
    if not ran:
        return row, "no-build", "did not build or run, not a kill"
    if "PASS " in runner and "TEST PASSED" in text:
        return row, "survived", "its test passed"
    return row, "killed", "its test failed"


def report(row, verdict, why):
    print(f"{verdict.upper():10s} {row['id']} {row['file']}:{row['line']} "
          f"{row['operator']} ({row['test']}): {why}", flush=True)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--tests", nargs="*", help="only the mutants of these tests")
    parser.add_argument("--ids", nargs="*", help="only these mutants")
    parser.add_argument("--build", default=str(ROOT / "build" / "mutants"))
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--timeout", type=int, default=900)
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
    print(f"mutants: {len(rows)} deliberate test bugs, each on a copy of the RTL", flush=True)
    results = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(run_one, r, build, args.timeout) for r in rows]
        for future in concurrent.futures.as_completed(futures):
            row, verdict, why = future.result()
            results.append((row, verdict, why))
            if verdict != "survived":
                report(row, verdict, why)

    # Read the proved list only now, so that it may change while the tests run
    equivalent = load_list(EQUIVALENT)
    for index, (row, verdict, why) in enumerate(results):
        if verdict == "survived":
            if row["id"] in equivalent:
                verdict = "equivalent"
                why = f"its test passed, proved by eqy: {equivalent[row['id']]}"
            report(row, verdict, why)
        results[index] = (row, verdict)
    bad = [(r, v) for r, v in results if v not in ("killed", "equivalent") and r["id"] not in waived]
    for row, verdict in results:
        if verdict != "killed" and row["id"] in waived:
            print(f"mutants: {row['id']} {verdict}, waived: {waived[row['id']]}")
    killed = sum(1 for _, v in results if v == "killed")
    proved = sum(1 for _, v in results if v == "equivalent")
    print(f"mutants: {killed} killed and {proved} proved equivalent of {len(results)}")
    print(f"{len(results) - len(bad)} passed, {len(bad)} failed")
    return 1 if bad else 0


if __name__ == "__main__":
    sys.exit(main())
