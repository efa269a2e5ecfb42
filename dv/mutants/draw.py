#!/usr/bin/env python3
"""Draw mutant lines with shuf and append them to the mutant table.

Lines are drawn once: rows already in the table are kept, and a later draw
only adds rows. Half of the draw comes from control lines (conditions, state,
handshakes and counters) and half from datapath lines. With --since, only the
lines added or changed since the given commit are drawn.
"""

import argparse
import pathlib
import re
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
HEADER = "id\tfile\tline\tkind\toperator\told\tnew\ttest\n"

# Test of each unit's files
UNIT_TESTS = [
    ("dsg_wr", "wr"),
    ("dsg_regs", "regs"),
    ("dsg_reset_bridge", "cdc"),
    ("dsg_cdc", "cdc"),
    ("dsg_dfe", "dfe"),
    ("dsg_eq", "eq"),
    ("dsg_tim", "tim_agc"),
    ("dsg_tone_corr", "tim_agc"),
    ("dsg_agc", "tim_agc"),
    ("dsg_acq", "acq_sync"),
    ("dsg_sbuf", "sbuf"),
    ("dsg_fmt", "fmt"),
    ("dsg_det", "det"),
    ("dsg_ldpc", "ldpc"),
    ("dsg_loop_track", "eq"),
    ("dsg_srv", "srv"),
    ("dsg_rd_", "top_two_reader_b2b"),
]

# Fixed list of one-line operators, tried in this order
OPERATORS = [
    ("eq-to-ne", r"(?<![=!<>])==(?!=)", "!="),
    ("ne-to-eq", r"!=(?!=)", "=="),
    ("and-to-or", r"&&", "||"),
    ("or-to-and", r"\|\|", "&&"),
    ("lt-to-le", r"(?<![<=])<(?![<=])", "<="),
    ("ge-to-gt", r">=", ">"),
    ("plus-to-minus", r"(?<![+'])\+(?![+:=])", "-"),
    ("minus-to-plus", r"(?<![-'])-(?![-:>=])", "+"),
    ("xor-to-or", r"(?<!\^)\^(?!\^)", "|"),
    ("one-to-zero", r"1'b1", "1'b0"),
    ("zero-to-one", r"1'b0", "1'b1"),
    ("drop-not", r"!(?=[A-Za-z_(])", ""),
    ("shift-right-to-left", r"(?<![<>])>>(?!>)", "<<"),
]

CONTROL = re.compile(r"\b(if|case|state|valid|ready|busy|count|done|start|last|grant|owner|"
                     r"enable|pending|full|empty|gate|seq|step|index|pointer|ptr)\b|_(valid|ready|"
                     r"count|state|busy|done|start|last)\b")


def unit_test(path):
    name = path.name
    for prefix, test in UNIT_TESTS:
        if name.startswith(prefix):
            return test
    return None


def changed_lines(commit):
    # Map each RTL file to the line numbers that differ from the commit, new files whole
    diff = subprocess.run(["git", "diff", "-U0", "--no-color", "--no-ext-diff", commit, "--",
                           "rtl"], cwd=ROOT, capture_output=True, text=True, check=True).stdout
    changed = {}
    current = None
    for line in diff.splitlines():
        if line.startswith("+++ "):
            current = line[6:] if line.startswith("+++ b/") else None
            if current is not None:
                changed.setdefault(current, set())
        elif line.startswith("@@") and current is not None:
            new = line.split()[2][1:]
            first, _, count = new.partition(",")
            count = int(count) if count else 1
            changed[current].update(range(int(first), int(first) + count))
    return changed


def candidate_lines(files=None, changed=None):
    # Collect every mutable line of the units' logic, outside assertions and comments
    rows = []
    for path in sorted((ROOT / "rtl").glob("dsg_*.sv")):
        name = path.relative_to(ROOT).as_posix()
        if files and name not in files:
            continue
        if changed is not None and name not in changed:
            continue
        test = unit_test(path)
        if test is None:
            continue
        in_check = False
        for number, text in enumerate(path.read_text().splitlines(), start=1):
            stripped = text.strip()
            if stripped.startswith("`ifndef SYNTHESIS"):
                in_check = True
            if in_check:
                if stripped.startswith("`endif"):
                    in_check = False
                continue
            if not stripped or stripped.startswith("//") or "localparam" in stripped \
                    or stripped.startswith(("input", "output", "parameter", "logic", "typedef",
                                            "import", "module", "function", "int ")):
                continue
            if changed is not None and number not in changed[name]:
                continue
            code = stripped.split("//", 1)[0]
            for op_name, pattern, replacement in OPERATORS:
                if re.search(pattern, code):
                    kind = "control" if CONTROL.search(code) else "datapath"
                    rows.append((path.relative_to(ROOT).as_posix(), number, kind, test, text))
                    break
    return rows


def mutate(text):
    code, sep, comment = text.partition("//")
    for op_name, pattern, replacement in OPERATORS:
        match = re.search(pattern, code)
        if match:
            new = code[:match.start()] + replacement + code[match.end():]
            return op_name, new + sep + comment
    return None, None


def shuf(items, count):
    # Draw with shuf so that the draw is taken once and recorded
    data = "\n".join(str(i) for i in range(len(items))) + "\n"
    out = subprocess.run(["shuf", "-n", str(count)], input=data, capture_output=True, text=True,
                         check=True).stdout
    return [items[int(x)] for x in out.split()]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--files", nargs="*", default=None,
                        help="draw only from these files, named as rtl/<file>.sv")
    parser.add_argument("--since", metavar="COMMIT", default=None,
                        help="draw only from lines added or changed since this commit")
    args = parser.parse_args()

    # Refuse a named file that holds no unit with a test
    if args.files:
        unknown = [f for f in args.files
                   if not (ROOT / f).is_file() or unit_test(ROOT / f) is None]
        if unknown:
            print("draw: no unit file with a test:", " ".join(unknown))
            return 2

    existing = TABLE.read_text().splitlines()[1:] if TABLE.exists() else []
    taken = {(r.split("\t")[1], r.split("\t")[2]) for r in existing}
    # Read the changed lines from git, which sees uncommitted edits as well
    changed = None
    if args.since:
        changed = changed_lines(args.since)
        print(f"draw: {sum(len(v) for v in changed.values())} lines changed since {args.since} "
              f"in {len(changed)} files")
    pool = [c for c in candidate_lines(args.files, changed) if (c[0], str(c[1])) not in taken]
    control = [c for c in pool if c[2] == "control"]
    datapath = [c for c in pool if c[2] == "datapath"]
    half = args.count // 2
    drawn = shuf(control, min(half, len(control))) + shuf(datapath, min(args.count - half,
                                                                         len(datapath)))
    print(f"draw: {len(pool)} candidate lines ({len(control)} control, {len(datapath)} datapath)")
    lines = existing[:]
    # Number new rows after the highest id, because rows whose line is gone leave the table
    next_id = max((int(r.split("\t")[0][1:]) for r in existing), default=0) + 1
    for file, number, kind, test, text in drawn:
        op_name, new = mutate(text)
        row = [f"M{next_id:02d}", file, str(number), kind, op_name, text.strip(), new.strip(),
               test]
        lines.append("\t".join(row))
        print(f"draw: M{next_id:02d} {file}:{number} {kind} {op_name} -> {test}")
        next_id += 1
    TABLE.write_text(HEADER + "".join(line + "\n" for line in lines))
    return 0


if __name__ == "__main__":
    sys.exit(main())
