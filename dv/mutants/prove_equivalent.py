#!/usr/bin/env python3
"""Prove that the mutants under dv/mutants/eqy/ and dv/mutants/sby/ leave their unit unchanged.

Each <id>.eqy compares the original unit (gold, read from rtl/) with a copy
that carries the mutant (gate, read from gate/rtl/) with eqy. Each <id>.sby
is a SymbiYosys miter of the original and the copy, whose module is renamed
with the suffix _mutant so that both can be read into one design. Both read
other files from rtl/ and dv/ of the project. The copy is made here, from the
mutant table, in a run folder under the build folder. Anything but a full
proof fails: a failed or undecided partition or miter, a read error, a missing
status or a time-out.

The mutants of EQUIV_FIRST are tried first with Yosys's own equivalence
passes on the .eqy file's gold and gate scripts, both flattened, with the
inputs of every black box compared as outputs and their outputs shared as
inputs. Those passes match the signals of both copies by name and prove
every match by induction, which takes seconds for these units where eqy's
partitions take minutes. Only a full proof counts. Any other end, a time-out
included, is no verdict, and eqy then runs as for every other mutant.
"""

import argparse
import concurrent.futures
import os
import pathlib
import re
import shutil
import signal
import subprocess
import sys
import time

HERE = pathlib.Path(__file__).resolve().parent
ROOT = HERE.parents[1]
sys.path.insert(0, str(HERE))

from run import apply, load_rows  # noqa: E402

# Mutants whose equivalence Yosys's passes prove in seconds
EQUIV_FIRST = ("M20", "M27", "M38", "M39")
EQUIV_TIME = 180


def eqy_sections(config):
    # Read the command lines of each section of an eqy file
    sections = {}
    current = None
    for line in config.read_text().splitlines():
        line = line.strip()
        if line.startswith("[") and line.endswith("]"):
            current = line[1:-1]
            sections[current] = []
        elif current is not None and line and not line.startswith("#"):
            sections[current].append(line)
    return sections


def equiv_script(config):
    # Build the Yosys script that proves gold and gate equal by matched names
    sections = eqy_sections(config)
    lines = []
    for side in ("gold", "gate"):
        lines += sections[side]
        lines += ["flatten", "expose -evert", f"rename -top {side}", f"design -stash {side}"]
    lines += ["design -copy-from gold -as gold gold", "design -copy-from gate -as gate gate",
              "equiv_make gold gate equiv", "hierarchy -top equiv", "async2sync",
              "equiv_simple -seq 5", "equiv_induct", "equiv_status -assert"]
    return "\n".join(lines) + "\n"


def prove_by_equiv(config, run_dir, env):
    """PASS when Yosys's passes prove every match, otherwise None and the reason."""
    script = run_dir / "equiv.ys"
    script.write_text(equiv_script(config))
    log = run_dir / "equiv.log"
    start = time.monotonic()
    with open(log, "w") as out:
        proc = subprocess.Popen(["yosys", "-q", "-l", str(log.with_suffix(".full.log")),
                                 str(script)], cwd=run_dir, env=env, stdout=out,
                                stderr=subprocess.STDOUT, start_new_session=True)
        try:
            code = proc.wait(timeout=EQUIV_TIME)
        except subprocess.TimeoutExpired:
            os.killpg(proc.pid, signal.SIGTERM)
            proc.wait()
            return None, f"no answer from Yosys's passes in {EQUIV_TIME} s"
    seconds = time.monotonic() - start
    full = log.with_suffix(".full.log")
    text = full.read_text(errors="replace") if full.exists() else ""
    if code == 0 and "Equivalence successfully proven!" in text:
        return "PASS", f"{seconds:.0f} s"
    return None, f"Yosys's passes ended with exit {code} after {seconds:.0f} s"


def prove(row, build, timeout, threads):
    eqy_config = HERE / "eqy" / f"{row['id']}.eqy"
    sby_config = HERE / "sby" / f"{row['id']}.sby"
    if eqy_config.exists() and sby_config.exists():
        return row, "ERROR", "both an eqy and an sby proof are given"
    run_dir = build / row["id"]
    if run_dir.exists():
        shutil.rmtree(run_dir)
    gate = run_dir / "gate"
    (gate / row["file"]).parent.mkdir(parents=True)
    shutil.copy(ROOT / row["file"], gate / row["file"])

    # Mutate the copy exactly as the mutant run does
    if not apply(row, gate):
        return row, "ERROR", "the drawn line is no longer in the file"
    (run_dir / "rtl").symlink_to(ROOT / "rtl")
    (run_dir / "dv").symlink_to(ROOT / "dv")

    # Rename the copy's module for a miter, which reads both copies at once
    if sby_config.exists():
        copy = gate / row["file"]
        module = pathlib.Path(row["file"]).stem
        text, count = re.subn(rf"^module {module}\b", f"module {module}_mutant",
                              copy.read_text(), flags=re.M)
        if count != 1:
            return row, "ERROR", f"no single module {module} in the copy"
        copy.write_text(text)
        cmd = ["sby", "-f", "-d", "work", str(sby_config)]
        tool = "sby"
    else:
        cmd = ["eqy", "-f", "-j", str(threads), "-d", "work", str(eqy_config)]
        tool = "eqy"

    env = dict(os.environ, TMPDIR="/tmp")

    # Try Yosys's equivalence passes first where they are fast
    tried = ""
    if tool == "eqy" and row["id"] in EQUIV_FIRST:
        print(f"running {row['id']} with Yosys's equivalence passes", flush=True)
        verdict, why = prove_by_equiv(eqy_config, run_dir, env)
        if verdict == "PASS":
            where = run_dir / "equiv.full.log"
            where = where.relative_to(ROOT) if where.is_relative_to(ROOT) else where
            return row, "PASS", f"Yosys's equivalence passes, {why}, log {where}"
        tried = f"{why}, then "
    log = run_dir / f"{tool}.log"
    start = time.monotonic()
    print(f"running {row['id']} with {tool}", flush=True)
    try:
        with open(log, "w") as out:
            proc = subprocess.Popen(cmd, cwd=run_dir, env=env, stdout=out,
                                    stderr=subprocess.STDOUT, start_new_session=True)
            try:
                proc.wait(timeout=timeout)
            except subprocess.TimeoutExpired:
                # Stop the solvers that the tool started as well
                os.killpg(proc.pid, signal.SIGTERM)
                proc.wait()
                return row, "TIMEOUT", f"no answer in {timeout} s"
    except FileNotFoundError:
        return row, "ERROR", f"{tool} is not installed"
    seconds = time.monotonic() - start

    # Read the verdict from the marker the tool leaves, never from the return code alone
    marks = [m for m in ("PASS", "FAIL", "UNKNOWN", "ERROR", "TIMEOUT")
             if (run_dir / "work" / m).exists()]
    verdict = marks[0] if len(marks) == 1 else "ERROR"
    where = log.relative_to(ROOT) if log.is_relative_to(ROOT) else log
    return row, verdict, f"{tried}{tool}, {seconds:.0f} s, log {where}"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--ids", nargs="*", help="only these mutants")
    parser.add_argument("--build", default=str(ROOT / "build" / "mutants" / "eqy"))
    parser.add_argument("--jobs", type=int, default=2, help="proofs at a time")
    parser.add_argument("--threads", type=int, default=4, help="eqy threads of each proof")
    parser.add_argument("--timeout", type=int, default=600)
    args = parser.parse_args()

    rows = {r["id"]: r for r in load_rows()}
    configs = sorted({p.stem for p in (HERE / "eqy").glob("*.eqy")} |
                     {p.stem for p in (HERE / "sby").glob("*.sby")})
    if args.ids is not None:
        configs = [c for c in configs if c in args.ids]
    unknown = [c for c in configs if c not in rows]
    if unknown:
        print(f"equivalence: no mutant row for {' '.join(unknown)}")
        return 1
    if not configs:
        print("equivalence: no proofs selected")
        return 1

    build = pathlib.Path(args.build).resolve()
    build.mkdir(parents=True, exist_ok=True)
    print(f"equivalence: {len(configs)} mutants, the original against a mutated copy", flush=True)
    results = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(prove, rows[c], build, args.timeout, args.threads) for c in configs]
        for future in concurrent.futures.as_completed(futures):
            row, verdict, why = future.result()
            results.append((row, verdict))
            word = "PROVED" if verdict == "PASS" else "FAILED"
            print(f"{word:7s} {row['id']} {row['file']}:{row['line']} {row['operator']}: "
                  f"{verdict}, {why}", flush=True)
    proved = sum(1 for _, v in results if v == "PASS")
    print(f"{proved} passed, {len(results) - proved} failed")
    return 0 if proved == len(results) else 1


if __name__ == "__main__":
    sys.exit(main())
