#!/usr/bin/env python3
"""Quasi-cyclic LDPC base matrix and decoder schedule for Dashoguz-PRML.

Run without arguments to rewrite dsg_code_pkg.sv beside this file, or with
--check to confirm that the committed package matches the generator.
"""

import argparse
import pathlib
import subprocess
import random
import sys

CIRC = 256
ROWS = 16
COLS = 144
INFO_COLS = COLS - ROWS
INFO_WEIGHT = 4
OUTER_SHIFT = 1
MIDDLE_ROW = 7
SEED = 20261220
EMPTY = -1
APP_BANKS = 4
APP_BANK_DEPTH = 36
SIGN_BANKS = 4
READY_DELAY = 7
WRITE_DELAY = 4
SCHEDULE_TRIES = 40
ITER_LIMIT = 650


def parity_part(base):
    # Set dual-diagonal parity in the IEEE 802.11n form
    first = INFO_COLS
    base[0][first] = OUTER_SHIFT
    base[MIDDLE_ROW][first] = 0
    base[ROWS - 1][first] = OUTER_SHIFT
    for j in range(1, ROWS):
        base[j - 1][first + j] = 0
        base[j][first + j] = 0


def info_rows(rng):
    # Spread four non-adjacent rows per column so that each row carries 32 columns
    for _ in range(1000):
        rows = []
        load = [0] * ROWS
        for _ in range(INFO_COLS):
            order = sorted(range(ROWS), key=lambda r: (load[r], rng.random()))
            pick = []
            for r in order:
                if all(abs(r - other) > 1 for other in pick):
                    pick.append(r)
                if len(pick) == INFO_WEIGHT:
                    break
            for r in pick:
                load[r] += 1
            rows.append(sorted(pick))
        if len(set(load)) == 1 and all(len(p) == INFO_WEIGHT for p in rows):
            return rows
    raise SystemExit("no balanced row placement found")


def makes_four_cycle(base, row, col, shift):
    # Check every pair of columns sharing two rows with the new entry
    for other_col in range(COLS):
        if other_col == col or base[row][other_col] == EMPTY:
            continue
        for other_row in range(ROWS):
            if other_row == row:
                continue
            if base[other_row][col] == EMPTY or base[other_row][other_col] == EMPTY:
                continue
            total = (shift - base[row][other_col] + base[other_row][other_col]
                     - base[other_row][col]) % CIRC
            if total == 0:
                return True
    return False


def base_matrix(seed=SEED):
    rng = random.Random(seed)
    base = [[EMPTY] * COLS for _ in range(ROWS)]
    parity_part(base)
    for col, rows in enumerate(info_rows(rng)):
        for row in rows:
            for _ in range(1000):
                shift = rng.randrange(CIRC)
                if not makes_four_cycle(base, row, col, shift):
                    base[row][col] = shift
                    break
            else:
                raise SystemExit(f"no shift found for row {row} column {col}")
    return base


def layers(base):
    # List each row's circulants as (column, shift)
    return [[(c, base[r][c]) for c in range(COLS) if base[r][c] != EMPTY]
            for r in range(ROWS)]


def replay(order, bank):
    # Step the decoder pipeline through one iteration and return its clocks and stalls
    pending = {}
    writes = {}
    write_free = 0
    clock = 0
    stalls = 0
    for row in range(ROWS):
        for col, _ in order[row]:
            while pending.get(col, -1) >= clock or writes.get(clock) == bank[col]:
                stalls += 1
                clock += 1
            clock += 1
        start = max(clock - 1 + READY_DELAY, write_free)
        for pos, (col, _) in enumerate(order[row]):
            pending[col] = start + pos + WRITE_DELAY
            writes[start + pos + WRITE_DELAY] = bank[col]
        write_free = start + len(order[row])
    return max(writes) + 1, stalls


def order_layers(rows, bank, rng):
    # List-schedule each layer, writing early the columns that later layers need
    order = []
    pending = {}
    writes = {}
    write_free = 0
    clock = 0
    for row in range(ROWS):
        left = list(rows[row])
        rng.shuffle(left)
        later = [set(c for c, _ in rows[r]) for r in (row + 1, row + 2) if r < ROWS]
        earlier = [set(c for c, _ in rows[r]) for r in (row - 1, row - 2) if r >= 0]

        def rank(item):
            col = item[0]
            need = sum(2 - k for k, cols in enumerate(later) if col in cols)
            wait = sum(2 - k for k, cols in enumerate(earlier) if col in cols)
            return (-need, wait)

        left.sort(key=rank)
        placed = []
        while left:
            for item in left:
                col = item[0]
                if pending.get(col, -1) < clock and writes.get(clock) != bank[col]:
                    left.remove(item)
                    placed.append(item)
                    break
            clock += 1
        start = max(clock - 1 + READY_DELAY, write_free)
        for pos, (col, _) in enumerate(placed):
            pending[col] = start + pos + WRITE_DELAY
            writes[start + pos + WRITE_DELAY] = bank[col]
        write_free = start + len(placed)
        order.append(placed)
    return order


def schedule(base, seed=SEED):
    # Pick APP banks and column order together, keeping the shortest iteration
    rng = random.Random(seed + 1)
    rows = layers(base)
    best = None
    for _ in range(SCHEDULE_TRIES):
        cols = list(range(COLS))
        rng.shuffle(cols)
        bank = [0] * COLS
        for n, col in enumerate(cols):
            bank[col] = n % APP_BANKS
        order = order_layers(rows, bank, rng)
        clocks, stalls = replay(order, bank)
        if best is None or clocks < best[0]:
            best = (clocks, stalls, order, bank)
    return best


def check(base):
    # Confirm weights and girth of at least six
    errors = []
    for col in range(COLS):
        weight = sum(1 for r in range(ROWS) if base[r][col] != EMPTY)
        want = INFO_WEIGHT if col < INFO_COLS else (3 if col == INFO_COLS else 2)
        if weight != want:
            errors.append(f"column {col} has weight {weight}, expected {want}")
    for c1 in range(COLS):
        for c2 in range(c1 + 1, COLS):
            shared = [r for r in range(ROWS)
                      if base[r][c1] != EMPTY and base[r][c2] != EMPTY]
            for i, r1 in enumerate(shared):
                for r2 in shared[i + 1:]:
                    total = (base[r1][c1] - base[r1][c2] + base[r2][c2]
                             - base[r2][c1]) % CIRC
                    if total == 0:
                        errors.append(f"four-cycle at rows {r1},{r2} columns {c1},{c2}")
    first = INFO_COLS
    if base[0][first] != base[ROWS - 1][first]:
        errors.append("outer shifts of the first parity column differ")
    for col in range(INFO_COLS):
        rows = [r for r in range(ROWS) if base[r][col] != EMPTY]
        if any(b - a == 1 for a, b in zip(rows, rows[1:])):
            errors.append(f"column {col} has adjacent rows {rows}")
    return errors


def check_schedule(base, sched):
    # Confirm that the schedule covers every circulant once and fits the iteration
    clocks, _, order, bank = sched
    errors = []
    for row in range(ROWS):
        want = sorted((c, base[row][c]) for c in range(COLS) if base[row][c] != EMPTY)
        if sorted(order[row]) != want:
            errors.append(f"layer {row} schedule does not match the matrix")
    for b in range(APP_BANKS):
        if bank.count(b) > APP_BANK_DEPTH:
            errors.append(f"APP bank {b} holds {bank.count(b)} columns")
    if replay(order, bank)[0] != clocks:
        errors.append("replayed iteration length differs")
    if clocks > ITER_LIMIT:
        errors.append(f"iteration takes {clocks} clocks, over {ITER_LIMIT}")
    return errors


def array_lines(values, indent, per_line=16):
    # Wrap a flat list of integers into lines of the package
    chunks = [values[n:n + per_line] for n in range(0, len(values), per_line)]
    out = []
    for n, chunk in enumerate(chunks):
        tail = "," if n < len(chunks) - 1 else ""
        out.append(indent + ", ".join(str(v) for v in chunk) + tail)
    return out


def emit(base, sched):
    clocks, stalls, order, bank = sched
    edges = [item for row in order for item in row]
    lengths = [len(row) for row in order]
    address = [0] * COLS
    used = [0] * APP_BANKS
    for col in range(COLS):
        address[col] = used[bank[col]]
        used[bank[col]] += 1
    sign_base = []
    sign_used = [0] * SIGN_BANKS
    for row in range(ROWS):
        sign_base.append(sign_used[row % SIGN_BANKS])
        sign_used[row % SIGN_BANKS] += lengths[row]
    col_row = []
    col_shift = []
    for col in range(COLS):
        rows = [r for r in range(ROWS) if base[r][col] != EMPTY]
        rows += [EMPTY] * (INFO_WEIGHT - len(rows))
        col_row.append(rows)
        col_shift.append([base[r][col] if r != EMPTY else 0 for r in rows])
    lines = [
        "// LDPC base matrix and decoder schedule",
        "// Generated by dsg_code_gen.py; edit the generator, not this file.",
        "",
        "package dsg_code_pkg;",
        "",
        f"  localparam int unsigned CODE_CIRC = {CIRC};",
        f"  localparam int unsigned CODE_ROWS = {ROWS};",
        f"  localparam int unsigned CODE_COLS = {COLS};",
        f"  localparam int unsigned CODE_MIDDLE_ROW = {MIDDLE_ROW};",
        f"  localparam int unsigned CODE_OUTER_SHIFT = {OUTER_SHIFT};",
        f"  localparam int unsigned CODE_EDGES = {len(edges)};",
        f"  localparam int unsigned CODE_COL_WEIGHT = {INFO_WEIGHT};",
        f"  localparam int unsigned CODE_LAYER_MAX = {max(lengths)};",
        "",
        "  // Shift of each circulant, -1 where the block is zero",
        "  localparam int CODE_SHIFT [CODE_ROWS][CODE_COLS] = '{",
    ]
    for r in range(ROWS):
        body = ", ".join(str(v) for v in base[r])
        tail = "," if r < ROWS - 1 else ""
        lines.append(f"    '{{{body}}}{tail}")
    lines += [
        "  };",
        "",
        "  // Decoder pipeline as replayed by the generator",
        f"  localparam int unsigned SCHED_READY_DELAY = {READY_DELAY};",
        f"  localparam int unsigned SCHED_WRITE_DELAY = {WRITE_DELAY};",
        f"  localparam int unsigned SCHED_ITER_CLOCKS = {clocks};",
        f"  localparam int unsigned SCHED_STALLS = {stalls};",
        "",
        "  // Circulants of one iteration in issue order, layer 0 first",
        "  localparam int SCHED_COL [CODE_EDGES] = '{",
    ]
    lines += array_lines([c for c, _ in edges], "    ")
    lines += ["  };", "", "  localparam int SCHED_SHIFT [CODE_EDGES] = '{"]
    lines += array_lines([s for _, s in edges], "    ")
    lines += ["  };", "", "  localparam int SCHED_BANK [CODE_EDGES] = '{"]
    lines += array_lines([bank[c] for c, _ in edges], "    ")
    lines += ["  };", "", "  localparam int SCHED_ADDR [CODE_EDGES] = '{"]
    lines += array_lines([address[c] for c, _ in edges], "    ")
    lines += ["  };", "", "  // Circulants per layer",
              "  localparam int LAYER_LEN [CODE_ROWS] = '{"]
    lines += array_lines(lengths, "    ")
    lines += [
        "  };",
        "",
        "  // Edge-sign banks, layer modulo SIGN_BANKS",
        f"  localparam int unsigned SIGN_BANKS = {SIGN_BANKS};",
        f"  localparam int unsigned SIGN_BANK_DEPTH = {max(sign_used)};",
        "  localparam int SIGN_BASE [CODE_ROWS] = '{",
    ]
    lines += array_lines(sign_base, "    ")
    lines += [
        "  };",
        "",
        "  // APP bank and word of each block column",
        f"  localparam int unsigned APP_BANKS = {APP_BANKS};",
        f"  localparam int unsigned APP_BANK_DEPTH = {max(used)};",
        "  localparam int APP_BANK [CODE_COLS] = '{",
    ]
    lines += array_lines(bank, "    ")
    lines += ["  };", "", "  localparam int APP_ADDR [CODE_COLS] = '{"]
    lines += array_lines(address, "    ")
    lines += [
        "  };",
        "",
        "  // Rows and shifts of each block column, -1 where unused",
        "  localparam int COL_ROW [CODE_COLS][CODE_COL_WEIGHT] = '{",
    ]
    for col in range(COLS):
        tail = "," if col < COLS - 1 else ""
        lines.append("    '{" + ", ".join(str(v) for v in col_row[col]) + "}" + tail)
    lines += ["  };", "", "  localparam int COL_SHIFT [CODE_COLS][CODE_COL_WEIGHT] = '{"]
    for col in range(COLS):
        tail = "," if col < COLS - 1 else ""
        lines.append("    '{" + ", ".join(str(v) for v in col_shift[col]) + "}" + tail)
    lines += ["  };", "", "endpackage", ""]
    return "\n".join(lines)


def formatted(text):
    """Lay the package out as the formatter does, so that the format check passes."""
    result = subprocess.run(["verible-verilog-format", "-"], input=text, capture_output=True,
                            text=True, check=True)
    return result.stdout


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--check", action="store_true")
    args = parser.parse_args()
    base = base_matrix()
    errors = check(base)
    print(f"code: {ROWS}x{COLS} circulants of {CIRC}, checking weights, rows and girth")
    sched = schedule(base)
    errors += check_schedule(base, sched)
    for e in errors:
        print("error:", e)
    if errors:
        return 1
    print(f"schedule: {sched[0]} clocks per iteration with {sched[1]} stalls "
          f"(limit {ITER_LIMIT})")
    out = pathlib.Path(__file__).with_name("dsg_code_pkg.sv")
    text = emit(base, sched)
    text = formatted(text)
    if args.check:
        if not out.exists() or out.read_text() != text:
            print("error: dsg_code_pkg.sv differs from the generator")
            return 1
        print("dsg_code_pkg.sv matches the generator")
        return 0
    out.write_text(text)
    print(f"wrote {out.name}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
