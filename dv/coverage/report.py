#!/usr/bin/env python3
"""Merge the Verilator coverage of the registered tests and judge the RTL's figures."""

import argparse
import collections
import os
import pathlib
import re
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parent.parent.parent
sys.path.insert(0, str(ROOT / "dv"))
from run_tests import KNOWN, TESTS, read_known, read_list  # noqa: E402

EXCLUSIONS = ROOT / "dv" / "coverage" / "exclusions"
PLAN = ROOT / "doc" / "verification.rst"
PLAN_SECTION = "Cover points"
COVER_FILES = "dsg_cover_*.sv"
TARGET = 90
ARMS = {"if", "else", "elsif", "case", "cond_then", "cond_else"}


class CoverageError(Exception):
    pass


def read_exclusions(path):
    # Take FILE FIRST-LAST REASON and cover NAME REASON rows, and refuse any without a reason
    exclusions = []
    covers = {}
    for number, text in enumerate(path.read_text().splitlines(), 1):
        text = text.strip()
        if not text or text.startswith("#"):
            continue
        words = text.split(None, 2)
        where = f"{os.path.relpath(path, ROOT)} line {number}"
        if words[0] == "cover":
            if len(words) < 3:
                raise CoverageError(f"{where}: a cover point and a reason are needed")
            covers[words[1]] = words[2]
            continue
        if len(words) < 3:
            raise CoverageError(f"{where}: a file, a line range and a reason are needed")
        name, span, reason = words
        first, _, last = span.partition("-")
        if not (first.isdigit() and (last or first).isdigit()):
            raise CoverageError(f"{where}: '{span}' is not a line range")
        first, last = int(first), int(last or first)
        source = ROOT / name
        if os.path.dirname(name) != "rtl" or not source.is_file():
            raise CoverageError(f"{where}: {name} is not a design file in rtl/")
        length = len(source.read_text().splitlines())
        if not 1 <= first <= last <= length:
            raise CoverageError(f"{where}: lines {first}-{last} lie outside {name} "
                                f"({length} lines)")
        exclusions.append({"file": name, "first": first, "last": last, "reason": reason,
                           "points": 0})
    return exclusions, covers


def read_plan(path):
    # Take the point names of the test plan's cover point table
    lines = path.read_text().splitlines()
    names = []
    for number, text in enumerate(lines):
        if text.strip() == PLAN_SECTION and number + 1 < len(lines) \
                and set(lines[number + 1].strip()) == {"~"}:
            break
    else:
        raise CoverageError(f"{os.path.relpath(path, ROOT)} has no section '{PLAN_SECTION}'")
    # Read the names in the first cell of each row, which may run over several lines
    cell = None
    for text in lines[number + 2:]:
        stripped = text.strip()
        if stripped and len(set(stripped)) == 1 and stripped[0] in "=-~^":
            break
        if stripped.startswith("* - "):
            cell = stripped[4:]
        elif cell is not None and stripped.startswith("- "):
            names += [name for name in re.findall(r"``(\w+)``", cell) if name != "Point"]
            cell = None
        elif cell is not None:
            cell += " " + stripped
    if not names:
        raise CoverageError(f"the section '{PLAN_SECTION}' names no cover point")
    if len(set(names)) != len(names):
        raise CoverageError(f"the section '{PLAN_SECTION}' names a cover point twice")
    return names


def dat_files(build, known, only=None):
    # Find the coverage.dat of every Verilator run in the test list, or of the named tests
    files = []
    missing = []
    rows = read_list(TESTS)
    if only:
        unknown = sorted(set(only) - {row[0] for row in rows})
        if unknown:
            raise CoverageError(f"unknown tests: {', '.join(unknown)}")
        rows = [row for row in rows if row[0] in only]
    for row in rows:
        if len(row) > 1 and row[1] == "script":
            if only:
                raise CoverageError(f"{row[0]} is a script test and carries no coverage")
            continue
        dat = build / row[0] / "verilator" / "coverage.dat"
        if dat.is_file():
            files.append(dat)
        elif row[0] in known:
            print(f"coverage: KNOWN, {row[0]} wrote no coverage.dat and is left out; "
                  f"{known[row[0]]}", flush=True)
        else:
            missing.append(row[0])
    if missing:
        raise CoverageError(f"no coverage.dat for {', '.join(missing)} "
                            "(run make test with COVERAGE=1 first)")

    # Refuse data older than the RTL or the cover points, which would mix in an earlier design
    sources = list((ROOT / "rtl").glob("*.sv")) + list((ROOT / "dv" / "tb").glob(COVER_FILES))
    newest = max(sources, key=lambda path: path.stat().st_mtime)
    stale = [dat.parent.parent.name for dat in files
             if dat.stat().st_mtime < newest.stat().st_mtime]
    if stale:
        raise CoverageError(f"the coverage.dat of {', '.join(stale)} is older than "
                            f"{os.path.relpath(newest, ROOT)} (run make test again)")
    return files


def split_point(line):
    # Split C '<key>' <count> into its fields and count, or give None
    if not line.startswith("C '") or line.count("'") < 2:
        return None
    key, _, count = line[3:].rpartition("'")
    count = count.strip()
    if not count.isdigit():
        return None
    try:
        fields = dict(item.split("\x02", 1) for item in key.split("\x01") if item)
    except ValueError:
        return None
    if not {"f", "l", "page"} <= fields.keys() or not fields["l"].isdigit():
        return None
    return fields, int(count)


def check_dat(path):
    # Refuse a file that verilator_coverage would read only in part
    text = path.read_text(encoding="latin-1").splitlines()
    if not text or not text[0].startswith("# SystemC::Coverage"):
        raise CoverageError(f"{os.path.relpath(path, ROOT)} has no coverage header")
    for number, line in enumerate(text[1:], 2):
        if split_point(line) is None:
            raise CoverageError(f"{os.path.relpath(path, ROOT)} line {number} is not a "
                                "coverage point")


def run_tool(cmd, log):
    with open(log, "w") as out:
        try:
            code = subprocess.run(cmd, stdout=out, stderr=subprocess.STDOUT).returncode
        except FileNotFoundError:
            raise CoverageError(f"{cmd[0]} is not installed")
    if code != 0:
        tail = pathlib.Path(log).read_text(errors="replace").splitlines()[-10:]
        raise CoverageError(f"{cmd[0]} exit {code}:\n" + "\n".join(tail))


def source_lines(span):
    lines = set()
    for part in filter(None, span.split(",")):
        first, _, last = part.partition("-")
        if not (first.isdigit() and (last or first).isdigit()):
            raise CoverageError(f"unparsed line range '{span}'")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


def read_points(merged):
    # Sum every RTL point over instances, builds and tests
    points = collections.defaultdict(int)
    plan_points = collections.defaultdict(int)
    spans = {}
    check_dat(merged)
    for number, line in enumerate(merged.read_text(encoding="latin-1").splitlines()[1:], 2):
        fields, count = split_point(line)
        page = fields["page"].split("/", 1)[0]
        kind = {"v_line": "line", "v_branch": "branch", "v_user": "user"}.get(page)
        if kind is None:
            raise CoverageError(f"{merged.name} line {number}: unexpected point type {page}")
        # Keep the design's own files, leaving out the RAM macro models in rtl/asap7
        name = os.path.relpath(os.path.realpath(fields["f"]), ROOT)
        if kind == "user" and os.path.dirname(name) == "dv/tb" \
                and pathlib.PurePath(name).match(COVER_FILES):
            # Sum each test plan point by its label over instances, builds and tests
            if not fields.get("o"):
                raise CoverageError(f"{merged.name} line {number}: cover point without a label")
            plan_points[fields["o"]] += count
            continue
        if os.path.dirname(name) != "rtl":
            continue
        comment = fields.get("o", "")
        if kind != "user" and comment != "block" and comment not in ARMS:
            raise CoverageError(f"{merged.name} line {number}: unexpected point '{comment}'")
        ident = (name, int(fields["l"]), fields.get("n", ""), comment, kind)
        points[ident] += count
        spans.setdefault(ident, set()).update(source_lines(fields.get("S") or ""))
    return points, plan_points, spans


def excluded_by(exclusions, name, line):
    for exclusion in exclusions:
        if exclusion["file"] == name and exclusion["first"] <= line <= exclusion["last"]:
            return exclusion
    return None


def figures(points, spans, exclusions):
    # Count the source lines and the branch arms of each file outside the exclusions
    lines = collections.defaultdict(dict)
    branches = collections.defaultdict(dict)
    covers = {}
    missed = []
    for ident, count in points.items():
        name, line, _, comment, kind = ident
        exclusion = excluded_by(exclusions, name, line)
        if exclusion:
            exclusion["points"] += 1
            continue
        if kind == "user":
            covers[ident] = count
            continue
        if comment in ARMS:
            branches[name][ident] = count > 0
        for number in spans[ident]:
            if excluded_by(exclusions, name, number):
                continue
            lines[name][number] = lines[name].get(number, False) or count > 0
        if count == 0:
            missed.append((name, line, comment))
    return lines, branches, covers, sorted(missed)


def percent(hit, total):
    return f"{100.0 * hit / total:5.1f} %" if total else "    -  "


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", default=str(ROOT / "build" / "test"),
                        help="folder of the make test run")
    parser.add_argument("--out", default=str(ROOT / "build" / "coverage"))
    parser.add_argument("--only", nargs="+", metavar="TEST",
                        help="judge only these tests' runs; the result is partial and never "
                             "passes or fails the targets")
    args = parser.parse_args()
    build = pathlib.Path(args.build).resolve()
    out = pathlib.Path(args.out).resolve()
    out.mkdir(parents=True, exist_ok=True)

    try:
        known = read_known()
        exclusions, cover_exclusions = read_exclusions(EXCLUSIONS)
        plan = read_plan(PLAN)
        unplanned = sorted(set(cover_exclusions) - set(plan))
        if unplanned:
            raise CoverageError(f"the exclusions name cover points that the test plan does not: "
                                f"{', '.join(unplanned)}")
        files = dat_files(build, known, args.only)

        # Check and merge the runs
        print(f"coverage: checking {len(files)} coverage.dat files", flush=True)
        for dat in files:
            check_dat(dat)
        merged = out / "merged.dat"
        merged.unlink(missing_ok=True)
        print("coverage: merging them with verilator_coverage", flush=True)
        run_tool(["verilator_coverage", "--write", str(merged)] + [str(f) for f in files],
                 out / "merge.log")
        if not merged.is_file():
            raise CoverageError("verilator_coverage wrote no merged file")

        # Annotate the sources for reading
        print(f"coverage: annotating the sources into {os.path.relpath(out, ROOT)}/annotated",
              flush=True)
        run_tool(["verilator_coverage", "--annotate", str(out / "annotated"),
                  "--annotate-min", "1", str(merged)], out / "annotate.log")

        points, plan_points, spans = read_points(merged)
        if not points:
            raise CoverageError("the merged data holds no point of an RTL file")
        unnamed = sorted(set(plan_points) - set(plan))
        if unnamed:
            raise CoverageError(f"cover points missing from the test plan: {', '.join(unnamed)}")
    except CoverageError as error:
        print(f"coverage: FAIL, {error}")
        return 1

    lines, branches, covers, missed = figures(points, spans, exclusions)
    (out / "missed.txt").write_text("".join(f"{name}:{line} {comment}\n"
                                            for name, line, comment in missed))

    # Print the figures per file
    print(f"{'File':28s} {'Lines':>15s} {'':7s} {'Branches':>15s}")
    line_hit = line_total = branch_hit = branch_total = 0
    for name in sorted(set(lines) | set(branches)):
        lh, lt = sum(lines[name].values()), len(lines[name])
        bh, bt = sum(branches[name].values()), len(branches[name])
        line_hit, line_total = line_hit + lh, line_total + lt
        branch_hit, branch_total = branch_hit + bh, branch_total + bt
        print(f"{name[4:]:28s} {lh:6d} / {lt:6d} {percent(lh, lt)} "
              f"{bh:6d} / {bt:6d} {percent(bh, bt)}")
    print(f"{'total':28s} {line_hit:6d} / {line_total:6d} {percent(line_hit, line_total)} "
          f"{branch_hit:6d} / {branch_total:6d} {percent(branch_hit, branch_total)}")

    # Report the exclusions and the cover properties
    for exclusion in exclusions:
        print(f"coverage: excluded {exclusion['file']} {exclusion['first']}-{exclusion['last']}, "
              f"{exclusion['points']} points: {exclusion['reason']}")
    stale = [e for e in exclusions if e["points"] == 0]
    if covers:
        hit = sum(1 for count in covers.values() if count)
        print(f"coverage: SVA cover properties of the RTL, {hit} of {len(covers)} reached")
    else:
        print("coverage: the RTL holds no SVA cover property")
    print(f"coverage: {len(missed)} points never reached are listed in "
          f"{os.path.relpath(out / 'missed.txt', ROOT)}")

    # Count the test plan's cover points
    absent = [name for name in plan if name not in plan_points]
    reached = [name for name in plan if plan_points.get(name, 0) > 0]
    unreached = [name for name in plan if name in plan_points and plan_points[name] == 0]
    waived = [name for name in unreached if name in cover_exclusions]
    open_points = [name for name in unreached if name not in cover_exclusions]
    for name in plan:
        count = plan_points.get(name)
        state = "absent" if count is None else f"{count:9d}"
        note = f"  excluded: {cover_exclusions[name]}" if name in cover_exclusions else ""
        print(f"cover {name:30s} {state}{note}")
    print(f"coverage: test plan cover points, {len(reached)} of {len(plan)} reached, "
          f"{len(waived)} unreached and excluded")
    (out / "cover_points.txt").write_text("".join(
        f"{name} {plan_points.get(name, 'absent')}\n" for name in plan))
    for name in sorted(set(cover_exclusions) & set(reached)):
        print(f"coverage: note, {name} is excluded but was reached")

    # A partial run only reports
    if args.only:
        for name in open_points + absent:
            print(f"coverage: not reached by the tests judged: {name}")
        print(f"coverage: PARTIAL, {len(files)} runs of {len(args.only)} tests judged, which is "
              "not the full check of make coverage")
        return 0

    if stale:
        for exclusion in stale:
            print(f"coverage: FAIL, the exclusion of {exclusion['file']} "
                  f"{exclusion['first']}-{exclusion['last']} holds no point")
        return 1
    if line_total == 0 or branch_total == 0:
        print("coverage: FAIL, no line or no branch was counted")
        return 1
    if absent:
        print(f"coverage: FAIL, no run carries the cover points {', '.join(absent)}")
        return 1
    # A point listed in the known issues is reported, not failed
    listed = {name[len("cover:"):]: why for name, why in known.items() if name.startswith("cover:")}
    for name in open_points:
        if name in listed:
            print(f"coverage: KNOWN, cover point {name} never reached; {listed[name]}")
    for name in sorted(set(listed) & set(reached)):
        print(f"coverage: cover point {name} is listed as a known issue but was reached")
    open_points = [name for name in open_points if name not in listed]
    if open_points:
        print(f"coverage: FAIL, cover points never reached: {', '.join(open_points)}")
        return 1

    # Judge the totals against the target
    met = line_hit * 100 >= TARGET * line_total and branch_hit * 100 >= TARGET * branch_total
    figure = (f"lines {percent(line_hit, line_total).strip()}, "
              f"branches {percent(branch_hit, branch_total).strip()}, target {TARGET} %, "
              f"cover points {len(reached)} of {len(plan)}")
    if met:
        print(f"coverage: PASS, {figure}")
        return 0
    if "coverage" in known:
        print(f"coverage: KNOWN, missed {figure}; {known['coverage']}")
        print(f"known issues: the coverage target is listed in {os.path.relpath(KNOWN, ROOT)}")
        return 0
    print(f"coverage: FAIL, missed {figure}")
    return 1

if __name__ == "__main__":
    sys.exit(main())
