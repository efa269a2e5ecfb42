#!/usr/bin/env python3
"""Servo demodulator vectors for tb_srv from the model of dsg_srv.

Usage: srv_vectors.py VEC_DIR
Writes srv_large.txt and srv_small.txt. Each case is three header lines, one line a
clock and a closing line:

  case <name> <clocks> <results>
  fmt <pre_len> <settle> <dft_len> <sam> <sam_len> <sam_window> <sam_tol> <track_bits>
      <wedge_bits> <burst_len> <burst_gap> <burst_edge> <phase_ofs> <gain> <weak> <step>
  tpl <template>
  <inputs> <samples> <expect> [<result>]
  done

The fmt line is one line in the file, all decimal. tpl is 64 hexadecimal digits, entry
t at bits 8t+7..8t. inputs is two hexadecimal digits: rst_n, servo_gate, set_valid,
acq_idle, wr_idle, dfe_valid, res_busy and host_in_reset from bit 0 up. servo_gate is the gate ahead of
the servo bit of the gate synchronizer, which the testbench places before dsg_srv.
samples holds the L lanes of dfe_sample, lane l at bits 8l+7..8l. expect is one
hexadecimal digit: srv_hold, srv_idle and res_send from bit 0 up, the unit's outputs in
that clock. In a clock with res_send high the line ends with the packed dsg_srv_result_t
that res must carry. res_busy is the model's stand-in for the crossing: high from the
clock after each send for ROUND_TRIP clocks and then for as long as a case forces it, and
low in reset. Every case begins with the reset low.
"""

import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
import srv_model  # noqa: E402
import srv_wedge  # noqa: E402

BUILDS = (("large", 8), ("small", 4))
ROUND_TRIP = 7
# Clocks from the port gate to the first sample of a wedge (the synchronizer and dsg_dfe)
# and to the unit's rise clock
SYNC_CLOCKS = 2
RISE_CLOCKS = 3
RESET_CLOCKS = 3
LEAD_CLOCKS = 8
GAP_CLOCKS = 100
IDLE_NOISE = 6
PEAK = 40.0
SNR_DB = 21.0
FMT_KEYS = ("pre_len", "settle", "dft_len", "sam", "sam_len", "sam_window", "sam_tol",
            "track_bits", "wedge_bits", "burst_len", "burst_gap", "burst_edge", "phase_ofs",
            "gain", "weak")
# Ratios of samples per servo bit and their steps
# Whether the rise in each clock after a reset was taken, by build and case, for the log
RESET_RISES = {}
# A 16-symbol SAM for the widest window and the tolerances above the default
WIDE_SAM = 0xE5B4
RATES = {"4": (4.0, 0x4000), "16/3": (16.0 / 3.0, 0x3000), "8": (8.0, 0x2000),
         "16": (16.0, 0x1000), "6.7": (6.7, srv_wedge.step_code(6.7))}


class Case:
    """The inputs of one case, clock by clock, and the model's outputs."""

    def __init__(self, name, lanes, fmt=None, rate="4", seed=1):
        self.name = name
        self.lanes = lanes
        self.fmt = dict(srv_model.DEFAULT_FMT, **(fmt or {}))
        self.spb, self.step = RATES[rate] if isinstance(rate, str) else rate
        self.round_trip = ROUND_TRIP
        self.rng = np.random.default_rng(seed)
        self.rows = {key: [] for key in ("rst_n", "gate", "set_valid", "acq_idle", "wr_idle",
                                         "host")}
        self.samples = []
        self.forced = set()
        self.notes = []
        self.reset(RESET_CLOCKS)
        self.idle(LEAD_CLOCKS)

    @property
    def clock(self):
        return len(self.samples)

    def push(self, rst_n=1, gate=0, set_valid=1, acq_idle=1, wr_idle=1, word=None, host=0):
        for key, value in (("rst_n", rst_n), ("gate", gate), ("set_valid", set_valid),
                           ("acq_idle", acq_idle), ("wr_idle", wr_idle), ("host", host)):
            self.rows[key].append(int(value))
        if word is None:
            word = self.rng.integers(-IDLE_NOISE, IDLE_NOISE + 1, self.lanes)
        self.samples.append(np.asarray(word, dtype=np.int64))

    def reset(self, clocks, gate=0, host=0):
        for _ in range(clocks):
            self.push(rst_n=0, gate=gate, host=host)

    def idle(self, clocks, **levels):
        for _ in range(clocks):
            self.push(**levels)

    def truncate(self, clocks):
        for key in self.rows:
            del self.rows[key][clocks:]
        del self.samples[clocks:]

    def force_busy(self, first, count):
        self.forced.update(range(first, first + count))

    def wedge_samples(self, track=0, wedge_no=0, offset=0.0, start=-0.3, ppm=0.0, snr_db=None,
                      seed=1, sam=None, pre_bits=None, extra_bits=8):
        bits = srv_wedge.wedge_bits_total(self.fmt, pre_bits) + extra_bits
        clocks = int(np.ceil((bits - start) * self.spb / self.lanes))
        x, places = srv_wedge.samples(self.fmt, self.spb, clocks * self.lanes, track, wedge_no,
                                      offset, start, ppm, PEAK, snr_db, seed, sam, pre_bits)
        return x.reshape(clocks, self.lanes), places

    def play(self, words, gate_clocks=None, gap=GAP_CLOCKS, rise=None, after=None):
        """Raise the port gate over the words; gate_clocks drops it early.

        The words follow the gate by SYNC_CLOCKS, as dsg_dfe's samples follow the servo gate
        at the top level. rise and after are dicts of input levels for the unit's rise clock
        and for every later clock of the wedge (acq_idle, wr_idle, set_valid). Returns the
        clock in which the port gate rises.
        """
        first = self.clock
        count = len(words) if gate_clocks is None else gate_clocks
        for j in range(len(words) + SYNC_CLOCKS):
            levels = {}
            if j == RISE_CLOCKS:
                levels = dict(rise or {})
            elif j > RISE_CLOCKS:
                levels = dict(after or {})
            word = words[j - SYNC_CLOCKS] if j >= SYNC_CLOCKS else None
            self.push(gate=int(j < count), word=word, **levels)
        self.idle(gap)
        return first

    def wedge(self, gap=GAP_CLOCKS, gate_clocks=None, rise=None, after=None, **wave):
        words, places = self.wedge_samples(**wave)
        return self.play(words, gate_clocks, gap, rise, after), places

    def clock_of_bit(self, bit, start=-0.3):
        """Wedge clock that holds the sample at servo bit bit of the written wedge."""
        return int(np.floor((bit - start) * self.spb / self.lanes))

    def run(self):
        """Run the synchronizer and the model over the case; returns one tuple a clock."""
        count = self.clock
        sync = srv_model.GateSync()
        synced = [sync.step(rst_n, gate) for rst_n, gate in zip(self.rows["rst_n"],
                                                                self.rows["gate"])]
        gate = np.array(synced + [0], dtype=np.int64)
        samples = np.array(self.samples, dtype=np.int64)
        unit = srv_model.Unit(self.lanes)
        last_send = None
        self.idle_at = []
        self.synced = synced
        lines = []
        busy = 0
        for t in range(count):
            # The crossing turns busy only after a send, and a forced clock holds it busy
            if not self.rows["rst_n"][t]:
                busy = 0
                last_send = None
            else:
                busy = int((last_send is not None and 0 < t - last_send <= self.round_trip)
                           or (t in self.forced and bool(busy)))
            inputs = {"rst_n": self.rows["rst_n"][t], "gate": int(gate[t]),
                      "set_valid": self.rows["set_valid"][t],
                      "acq_idle": self.rows["acq_idle"][t], "wr_idle": self.rows["wr_idle"][t],
                      "host_in_reset": self.rows["host"][t], "res_busy": busy,
                      "fmt": self.fmt, "step": self.step}
            out = unit.step(t, inputs, lambda c: (samples[c:], gate[c:count]))
            out["busy"] = busy
            if out["send"]:
                last_send = t
            self.idle_at.append(out["idle"])
            recent = self.rows["gate"][max(0, t - 3):t + 1] + synced[max(0, t - 2):t + 1]
            valid = int(any(recent) or t % 3 == 0)
            lines.append((self.rows, t, valid, samples[t], out))
        self.unit = unit
        return lines

    def unit_idle(self, t):
        return bool(self.idle_at[t])

    def text(self):
        lines = self.run()
        self.run_sends = [line[4]["send"] for line in lines]
        sends = sum(1 for line in lines if line[4]["send"])
        fmt = self.fmt
        out = [f"case {self.name} {len(lines)} {sends}",
               "fmt " + " ".join(str(int(fmt[key])) for key in FMT_KEYS) + f" {self.step}",
               "tpl " + pack(fmt["template"], 8)]
        for rows, t, valid, word, result in lines:
            bits = (rows["rst_n"][t], rows["gate"][t], rows["set_valid"][t],
                    rows["acq_idle"][t], rows["wr_idle"][t], valid, int(result["busy"]),
                    rows["host"][t])
            control = sum(int(b) << i for i, b in enumerate(bits))
            expect = result["hold"] | (result["idle"] << 1) | (result["send"] << 2)
            line = f"{control:02x} {pack(word, 8)} {expect:x}"
            if result["send"]:
                line += f" {srv_model.pack_result(result['result']):049x}"
            out.append(line)
        out.append("done")
        return out, sends


def pack(values, width):
    word = 0
    for i, value in enumerate(values):
        word |= (int(value) & ((1 << width) - 1)) << (width * i)
    return f"{word:0{(width * len(values) + 3) // 4}x}"


def result_of(case, first):
    """Model result of the wedge whose gate rose in clock first."""
    for c0, wedge in case.unit.wedges:
        if c0 == first + RISE_CLOCKS:
            return wedge
    raise AssertionError(f"{case.name}: no wedge taken in clock {first}")


def expect(condition, what):
    if not condition:
        raise AssertionError(what)


# Cases, each a function of the lane count returning its Case and checks

def case_nco(lanes, rate):
    case = Case(f"nco_{rate.replace('/', '_')}", lanes, rate=rate, seed=11)
    wedges = []
    for n, (start, ppm, offset) in enumerate(((-0.3, 0.0, 0.0), (-0.8, 200.0, 0.1),
                                               (0.4, -200.0, 0.9), (-0.05, 120.0, 0.3))):
        first, _ = case.wedge(track=0x1234 + 977 * n, wedge_no=17 + n, offset=offset,
                              start=start, ppm=ppm)
        wedges.append((first, 0x1234 + 977 * n + (1 if offset > 0.5 else 0), 17 + n))

    def check():
        for first, track, wedge_no in wedges:
            wedge = result_of(case, first)
            expect(wedge.result["status"] == srv_model.SRV_OK, f"{case.name}: wedge not OK")
            expect(wedge.result["track"] == track and wedge.result["wedge"] == wedge_no,
                   f"{case.name}: track or wedge number wrong")
    return case, check


def sam_symbols(fmt):
    return [(fmt["sam"] >> (fmt["sam_len"] - 1 - i)) & 1 for i in range(fmt["sam_len"])]


def case_sam_places(lanes):
    """The SAM written at every place of the search and next to each, with the gate on the
    preamble's first bit, so that only the places a whole number of tone periods from P
    find it."""
    out = []
    for window in (srv_model.DEFAULT_FMT["sam_window"], 15, 3, 0):
        reach = (window + 2) // 4
        fmt = {"pre_len": 80, "sam_window": window}
        if window == 15:
            fmt.update(sam=WIDE_SAM, sam_len=16, sam_tol=1)
        if window == 3:
            fmt.update(sam_tol=min(srv_model.DEFAULT_FMT["sam_tol"], 2))
        case = Case(f"sam_places_w{window}", lanes, fmt=fmt, seed=12 + window)
        place = fmt["pre_len"]
        shifts = [4 * k for k in range(-reach, reach + 1)]
        shifts += [4 * reach + 4, -4 * reach - 4, 2, -2, 1, -1, 4 * reach + 1, 3]
        plan = []
        for shift in shifts:
            first, _ = case.wedge(track=300 + shift, wedge_no=5, pre_bits=place + shift,
                                  start=-0.3)
            plan.append((first, shift))

        def check(case=case, plan=plan, reach=reach, place=place):
            for first, shift in plan:
                res = result_of(case, first).result
                if shift % 4 == 0 and abs(shift) <= 4 * reach:
                    expect(res["status"] == srv_model.SRV_OK and res["sam_pos"] == place + shift,
                           f"{case.name}: shift {shift} not found at {place + shift}")
                else:
                    expect(res["status"] == srv_model.SRV_SAM_MISSED,
                           f"{case.name}: shift {shift} not missed")
        out.append((case, check))
    return out


def case_gate_placement(lanes):
    """The gate placed at each end of the window and between, and 2.5 servo bits late with
    window 3, so that the SAM is found the whole tone periods nearest to the error from P."""
    out = []
    for window, errors in ((srv_model.DEFAULT_FMT["sam_window"], None), (3, (2.5, -2.5, 1.5,
                                                                            -1.5, 0.5))):
        if errors is None:
            errors = (-window, window, -window + 0.5, window - 0.5, -2.5, 2.5, 1.0, -1.0)
        fmt = {"pre_len": 72, "sam_window": window}
        if window == 3:
            fmt.update(sam_tol=min(srv_model.DEFAULT_FMT["sam_tol"], 2))
        case = Case(f"gate_placement_w{window}", lanes, fmt=fmt, seed=40 + window)
        plan = []
        for error in errors:
            first, _ = case.wedge(track=600, wedge_no=6, start=error)
            plan.append((first, error))

        def check(case=case, plan=plan):
            for first, error in plan:
                res = result_of(case, first).result
                place = case.fmt["pre_len"] - 4 * int(np.floor(error / 4.0 + 0.5))
                expect(res["status"] == srv_model.SRV_OK and res["sam_pos"] == place
                       and res["track"] == 600,
                       f"{case.name}: gate {error:+} servo bits off, SAM not at {place}")
        out.append((case, check))
    return out


def case_wrong_sams(lanes):
    """The SAM written inverted, damaged at one symbol beyond the tolerance, and read with
    srv_phase_ofs one and two servo bits off, at several gate places: never OK."""
    out = []
    base = srv_model.DEFAULT_FMT
    mask = (1 << base["sam_len"]) - 1
    damaged = base["sam"]
    for bit in range(base["sam_tol"] + 1):
        damaged ^= 1 << (2 * bit + 1)
    plans = (("sam_inverted", {}, {"sam": base["sam"] ^ mask}),
             ("sam_damaged", {}, {"sam": damaged}),
             ("phase_ofs_plus1", {"phase_ofs": 1 << 14}, {}),
             ("phase_ofs_minus1", {"phase_ofs": (-(1 << 14)) & 0xFFFF}, {}),
             ("phase_ofs_plus2", {"phase_ofs": 1 << 15}, {}))
    for name, fmt, wave in plans:
        case = Case(name, lanes, fmt=fmt, seed=50)
        plan = []
        reach = (base["sam_window"] + 2) // 4
        for n, shift in enumerate(4 * k for k in range(-reach, reach + 1)):
            first, _ = case.wedge(track=700 + n, wedge_no=n, pre_bits=base["pre_len"] + shift,
                                  start=-0.2 - 0.15 * n, snr_db=SNR_DB, seed=500 + n, **wave)
            plan.append(first)

        def check(case=case, plan=plan):
            for first in plan:
                res = result_of(case, first).result
                expect(res["status"] == srv_model.SRV_SAM_MISSED, f"{case.name}: not missed")
        out.append((case, check))
    return out


def solve_target(x, coef, target):
    """Change x by a few codes so that sum(x coef) is exactly target."""
    moved = solve_boundary(x, coef, target)
    expect(moved is not None and int(np.sum(moved * coef)) == target, "target not reached")
    return moved


def case_weak_edges(lanes):
    """SAM symbols whose sums lie exactly on the weak threshold and one step inside it, for
    symbols 1 and 0, and srv_weak 0 and 4095."""
    out = []
    case = Case("weak_edges", lanes, seed=60)
    plan = []
    tol = case.fmt["sam_tol"]
    for sign in (1, -1):
        for inside in (0, 1):
            words, _ = case.wedge_samples(track=800, wedge_no=8, start=-0.35)
            gate = np.ones(len(words), dtype=np.int64)
            probe = srv_model.Wedge(case.fmt, case.step, lanes, words, gate)
            pattern = sam_symbols(case.fmt)
            chosen = [i for i, bit in enumerate(pattern) if bit == (sign > 0)][:tol + 1]
            index = ((probe.qpos - probe.align * (1 << 16)) & srv_model.POS_MASK) >> 17
            tindex = (((probe.qpos - probe.align * (1 << 16)) & srv_model.POS_MASK) >> 12) & 31
            tpl = np.array(case.fmt["template"], dtype=np.int64)
            flat = words.reshape(-1).copy()
            first_m = probe.sam["m"] - case.fmt["sam_len"] + 1
            target = sign * (probe.threshold - inside)
            for i in chosen:
                where = np.flatnonzero(index == first_m + i)
                where = where[where >= (probe.pre["close"] - 1) * lanes]
                flat[where] = solve_target(flat[where], tpl[tindex[where]], target)
            trial = srv_model.Wedge(case.fmt, case.step, lanes, flat.reshape(-1, lanes), gate)
            dec = trial.decisions
            for i in chosen:
                expect(dec["sums"][first_m + i - dec["first"] - 1] == target,
                       "weak_edges: sum not on the threshold")
            plan.append((case.play(flat.reshape(-1, lanes)), inside))

    def check(case=case, plan=plan):
        for first, inside in plan:
            res = result_of(case, first).result
            if inside:
                expect(res["status"] == srv_model.SRV_SAM_MISSED, "weak_edges: weak taken")
            else:
                expect(res["status"] == srv_model.SRV_OK and res["track"] == 800,
                       "weak_edges: symbol on the threshold weak")
    out.append((case, check))

    # No symbol weak, and every symbol weak
    for weak, status in ((0, srv_model.SRV_OK), (4095, srv_model.SRV_SAM_MISSED)):
        case = Case(f"weak_{weak}", lanes, fmt={"weak": weak}, seed=61)
        firsts = [case.wedge(track=810 + n, wedge_no=n, start=-0.1 - 0.4 * n)[0]
                  for n in range(2)]

        def check(case=case, firsts=firsts, status=status):
            for first in firsts:
                expect(result_of(case, first).result["status"] == status,
                       f"{case.name}: status")
        out.append((case, check))
    return out


def case_sam_tol(lanes):
    """Written SAMs with symbol errors against tolerances 0 to 3 at the default window."""
    out = []
    for tol, errors in ((0, 0), (0, 1), (1, 1), (1, 2), (2, 2), (2, 3), (3, 3), (3, 4)):
        fmt = {"sam_tol": tol}
        if tol >= 2:
            fmt.update(sam=WIDE_SAM, sam_len=16)
        sam = fmt.get("sam", srv_model.DEFAULT_FMT["sam"])
        for bit in (1, 4, 6, 2, 11)[:errors]:
            sam ^= 1 << bit
        case = Case(f"sam_tol{tol}_err{errors}", lanes, fmt=fmt, seed=14 + tol)
        first, _ = case.wedge(track=77, wedge_no=3, sam=sam)

        def check(case=case, first=first, tol=tol, errors=errors):
            res = result_of(case, first).result
            found = res["status"] == srv_model.SRV_OK and res["sam_pos"] == case.fmt["pre_len"]
            expect(found == (errors <= tol), f"{case.name}: SAM found is {found}")
            expect(found or res["status"] == srv_model.SRV_SAM_MISSED,
                   f"{case.name}: another place taken")
        out.append((case, check))
    return out


def case_gray(lanes):
    """Track numbers n and n + 1 whose Gray codes differ in each bit, head between them."""
    width = 24
    case = Case("gray", lanes, fmt={"track_bits": width, "wedge_bits": 12}, seed=15)
    rng = np.random.default_rng(151)
    plan = []
    for bit in range(width):
        high = int(rng.integers(0, 1 << max(width - bit - 1, 1))) << (bit + 1)
        track = (high | ((1 << bit) - 1)) & ((1 << width) - 1)
        expect((srv_wedge.gray(track) ^ srv_wedge.gray(track + 1)) == 1 << bit, "gray plan")
        offset = (0.4, 0.6, 0.5)[bit % 3]
        wedge_no = int(rng.integers(0, 4096))
        first, _ = case.wedge(track=track, wedge_no=wedge_no, offset=offset, start=-0.6)
        plan.append((first, track, wedge_no))

    def check():
        for first, track, wedge_no in plan:
            res = result_of(case, first).result
            expect(res["status"] == srv_model.SRV_OK, "gray: wedge not OK")
            expect(res["track"] in (track, track + 1), f"gray: track {res['track']} for {track}")
            expect(res["wedge"] == wedge_no, "gray: wedge number wrong")
    return case, check


def case_burst_edges(lanes, rate):
    """Samples exactly on each burst window's first servo bit and end, at beta 0 and 4.

    srv_phase_ofs is set to the preamble's angle, or one below it, so that beta is 0 or
    4 and the corrected positions of the grid fall on or just below whole servo bits. The
    samples nearest each bound are made large, so that a window that takes one sample too
    many or too few gives another magnitude.
    """
    out = []
    probe_case = Case("probe", lanes, rate=rate)
    words, _ = probe_case.wedge_samples(track=40, wedge_no=9, offset=0.2, start=-0.3)
    gate = np.ones(len(words), dtype=np.int64)
    angle = srv_model.Wedge(probe_case.fmt, probe_case.step, lanes, words, gate).pre["angle"]
    for shift in (0, 1):
        # Placing the positions up to a servo bit off their boundaries weakens the symbols,
        # so no symbol is weak here
        fmt = dict(probe_case.fmt, phase_ofs=(angle - shift) & 0xFFFF, weak=0)
        trial = srv_model.Wedge(fmt, probe_case.step, lanes, words, gate)
        expect(trial.beta == 4 * shift and len(trial.bursts) == 4, "burst_edges: beta not placed")
        marked = words.copy().reshape(-1)
        on_bound = 0
        for burst in trial.bursts:
            for bit in (burst["first"], burst["end"]):
                exact = bit << 16
                near = np.flatnonzero(np.abs(trial.qpos - exact) < probe_case.step)
                on_bound += int(np.count_nonzero(trial.qpos[near] == exact))
                for k in near:
                    marked[k] = 100 if trial.qpos[k] >= exact else -100
        expect((on_bound > 0) == (shift == 0), "burst_edges: grid not on the bounds")
        case = Case(f"burst_edges_{rate.replace('/', '_')}_beta{4 * shift}", lanes, fmt=fmt,
                    rate=rate, seed=17 + shift)
        first = case.play(marked.reshape(-1, lanes))

        def check(case=case, first=first):
            wedge = result_of(case, first)
            expect(wedge.result["status"] == srv_model.SRV_OK, f"{case.name}: not OK")
            expect(wedge.result["track"] == 40, f"{case.name}: track wrong")
        out.append((case, check))
    return out


def solve_boundary(x, coef, target=0):
    """Change x by a few codes so that sum(x coef) is exactly target (zero unless given)."""
    x = x.copy()
    residual = int(np.sum(x * coef)) - target
    order = np.argsort(-np.abs(coef))
    for _ in range(400):
        if residual == 0:
            return x
        moved = False
        for k in order:
            c = int(coef[k])
            if c != 0 and abs(residual) >= abs(c):
                d = -1 if residual * c > 0 else 1
                x[k] += d
                residual += d * c
                moved = True
                break
        if not moved:
            break

    # Search the fewest one-code moves that cancel what is left
    values = {}
    for k in range(coef.size):
        if coef[k] != 0:
            values.setdefault(int(coef[k]), []).append(k)
            values.setdefault(-int(coef[k]), []).append(k)
    reach = {residual: []}
    frontier = [residual]
    for _ in range(8):
        following = []
        for rest in frontier:
            for value in values:
                moved = rest + value
                if moved not in reach and abs(moved) <= 4096:
                    reach[moved] = reach[rest] + [value]
                    following.append(moved)
        if 0 in reach:
            break
        frontier = following
    if 0 not in reach:
        return None
    used = {}
    for value in reach[0]:
        k = values[value][used.get(value, 0) % len(values[value])]
        used[value] = used.get(value, 0) + 1
        x[k] += 1 if coef[k] == value else -1
    return x


def case_octants(lanes):
    """Preamble DFT vectors on every octant boundary of the CORDIC, and I = Q = 0.

    The preamble's start phase puts the vector near the boundary, and a few samples of
    the DFT window are then moved by a code or two so that I or Q is zero or |I| = |Q|.
    """
    case = Case("cordic_octants", lanes, seed=18)
    plan = []
    rules = (("q0", 1, 0), ("diag", 1, 1), ("i0", 0, 1), ("anti", -1, 1), ("q0", -1, 0),
             ("diag", -1, -1), ("i0", 0, -1), ("anti", 1, -1))
    for octant, (rule, i_sign, q_sign) in enumerate(rules):
        words, _ = case.wedge_samples(track=500 + octant, wedge_no=octant, start=-octant / 2.0)
        flat = words.reshape(-1).copy()
        gate = np.ones(len(words), dtype=np.int64)
        probe = srv_model.Wedge(case.fmt, case.step, lanes, words, gate)
        close = probe.pre["close"]
        n = probe.pos >> 16
        phi = (probe.pos >> 10) & 255
        index = np.flatnonzero((n >= case.fmt["settle"])
                               & (n < case.fmt["settle"] + case.fmt["dft_len"]))
        index = index[index < close * lanes]
        cos_k, sin_k = srv_model.cosv(phi[index]), srv_model.sinv(phi[index])
        coef = {"q0": sin_k, "i0": cos_k, "diag": cos_k - sin_k, "anti": cos_k + sin_k}[rule]
        moved = solve_boundary(flat[index], coef)
        expect(moved is not None, f"cordic_octants: octant {octant} not reachable")
        flat[index] = moved
        trial = srv_model.Wedge(case.fmt, case.step, lanes, flat.reshape(-1, lanes), gate)
        i_sum, q_sum = trial.pre["i"], trial.pre["q"]
        signs = (np.sign(i_sum), np.sign(q_sum))
        expect(signs == (i_sign, q_sign) and (rule != "diag" or i_sum == q_sum)
               and (rule != "anti" or i_sum == -q_sum), f"cordic_octants: octant {octant} "
               f"gave I {i_sum} Q {q_sum}")
        plan.append(case.play(flat.reshape(-1, lanes)))
    words, _ = case.wedge_samples(track=600, wedge_no=1)
    gate = np.ones(len(words), dtype=np.int64)
    probe = srv_model.Wedge(case.fmt, case.step, lanes, words, gate)
    flat = words.reshape(-1).copy()
    n = probe.pos >> 16
    flat[(n >= case.fmt["settle"]) & (n < case.fmt["settle"] + case.fmt["dft_len"])] = 0
    zero = case.play(flat.reshape(-1, lanes))

    def check():
        for first in plan:
            expect(result_of(case, first).pre is not None, "cordic_octants: no preamble")
        wedge = result_of(case, zero)
        expect(wedge.pre["i"] == 0 and wedge.pre["q"] == 0 and wedge.pre["mag"] == 0,
               "cordic_octants: zero vector not zero")
    return [(case, check)]


def case_drops(lanes):
    """The gate dropped in the middle of each field and of the preamble window."""
    out = []
    for rate in ("4", "16/3"):
        case = Case(f"gate_drop_{rate.replace('/', '_')}", lanes, rate=rate, seed=19)
        _, places = case.wedge_samples()
        fmt = case.fmt
        middles = {"preamble": fmt["settle"] + fmt["dft_len"] // 2,
                   "sam": places["sam"] + fmt["sam_len"],
                   "track": places["track"] + fmt["track_bits"],
                   "wedge": places["wedge"] + fmt["wedge_bits"]}
        for name in "ABCD":
            middles[name] = places[name] + fmt["burst_len"] // 2
        plan = []
        for field, bit in middles.items():
            first, _ = case.wedge(track=900, wedge_no=44, gate_clocks=case.clock_of_bit(bit))
            plan.append((field, first))

        # Gate low in the clock that would close burst D, and high through it
        words, _ = case.wedge_samples(track=901, wedge_no=45)
        probe = srv_model.Wedge(fmt, case.step, lanes, words, np.ones(len(words), dtype=int))
        close_d = probe.bursts[3]["close"]
        at_close = case.play(words, gate_clocks=close_d)
        after_close = case.play(words, gate_clocks=close_d + 1)

        def check(case=case, plan=plan, at_close=at_close, after_close=after_close):
            for field, first in plan:
                res = result_of(case, first).result
                expect(res["status"] == srv_model.SRV_GATE_DROP, f"{case.name}: {field} no drop")
            valid = [result_of(case, first).result["valid"] for _, first in plan]
            expect(valid == [0, 0x01, 0x03, 0x07, 0x0F, 0x1F, 0x3F, 0x7F],
                   f"{case.name}: valid bits {[hex(v) for v in valid]}")
            res = result_of(case, at_close).result
            expect(res["status"] == srv_model.SRV_GATE_DROP and res["valid"] == 0x7F,
                   f"{case.name}: gate low at burst D's close")
            res = result_of(case, after_close).result
            expect(res["status"] == srv_model.SRV_OK, f"{case.name}: gate low after D's close")
        out.append((case, check))
    return out


def case_drops_after(lanes):
    """The gate dropped in the clock in which the preamble window, the SAM, the track and
    wedge fields and bursts A to C complete, which leaves that field out, and in the clock
    after it, so that the field becomes valid after the fall and must be in the result."""
    out = []
    for rate in ("4", "16/3"):
        case = Case(f"gate_drop_after_{rate.replace('/', '_')}", lanes, rate=rate, seed=32)
        words, _ = case.wedge_samples(track=902, wedge_no=46)
        probe = srv_model.Wedge(case.fmt, case.step, lanes, words,
                                np.ones(len(words), dtype=np.int64))
        done = {"preamble": probe.pre["close"], "sam": probe.sam["clock"],
                "track": probe.track["clock"], "wedge": probe.wedge["clock"]}
        for k, burst in enumerate(probe.bursts[:3]):
            done[f"burst {k}"] = burst["close"]
        after = [case.play(words, gate_clocks=clock + 1) for clock in done.values()]
        at = [case.play(words, gate_clocks=clock) for clock in done.values()]

        def check(case=case, after=after, at=at):
            valid = [result_of(case, first).result["valid"] for first in after]
            expect(valid == [0x01, 0x03, 0x07, 0x0F, 0x1F, 0x3F, 0x7F],
                   f"{case.name}: valid bits {[hex(v) for v in valid]} after completion")
            valid = [result_of(case, first).result["valid"] for first in at]
            expect(valid == [0x00, 0x01, 0x03, 0x07, 0x0F, 0x1F, 0x3F],
                   f"{case.name}: valid bits {[hex(v) for v in valid]} at completion")
        out.append((case, check))
    return out


def case_gates(lanes):
    """Refused gates, a gate while the set is not valid, and the wedges after them."""
    case = Case("gate_rules", lanes, seed=20)
    refused_acq, _ = case.wedge(track=10, wedge_no=1, rise={"acq_idle": 0})
    refused_wr, _ = case.wedge(track=11, wedge_no=2, rise={"wr_idle": 0})
    ignored, _ = case.wedge(track=12, wedge_no=3, rise={"set_valid": 0})
    taken, _ = case.wedge(track=13, wedge_no=4, rise={"acq_idle": 1})
    refused_both, _ = case.wedge(track=14, wedge_no=5, rise={"acq_idle": 0, "wr_idle": 0})
    ignored_both, _ = case.wedge(track=15, wedge_no=6, rise={"set_valid": 0, "acq_idle": 0})
    late, _ = case.wedge(track=16, wedge_no=7, rise={"acq_idle": 1}, after={"acq_idle": 0,
                                                                          "wr_idle": 0,
                                                                          "set_valid": 0})

    def check():
        for first in (refused_acq, refused_wr, refused_both):
            expect(any(t == first + RISE_CLOCKS and r["status"] == srv_model.SRV_REFUSED
                       for t, r in case.unit.results), "gate_rules: gate not refused")
        for first in (ignored, ignored_both):
            expect(all(c0 != first + RISE_CLOCKS for c0, _ in case.unit.wedges)
                   and all(t != first + RISE_CLOCKS for t, _ in case.unit.results),
                   "gate_rules: gate taken")
        for first in (taken, late):
            expect(result_of(case, first).result["status"] == srv_model.SRV_OK,
                   "gate_rules: no OK")
    return [(case, check)]


def case_resets(lanes):
    """A channel reset in mid-wedge and with a result waiting, then wedges just after it.

    gate_q resets to 1, so a gate that rises in the first clock after the reset is not
    taken, while one that rises in the second clock is.
    """
    out = []

    # Reset in mid-wedge with the gate still high, which is then ignored until it falls
    case = Case("reset_mid_wedge", lanes, seed=21)
    words, _ = case.wedge_samples(track=21, wedge_no=7)
    half = len(words) // 2
    for j, word in enumerate(words):
        case.push(rst_n=int(not half <= j < half + 3), gate=1, word=word)
    case.idle(GAP_CLOCKS)
    case.reset(2)
    case.idle(1)
    case.play(case.wedge_samples(track=22, wedge_no=8)[0])

    def check(case=case):
        expect([r["track"] for _, r in case.unit.results] == [22], "reset_mid_wedge: results")
    out.append((case, check))

    # Reset in mid-wedge with the gate falling in it, a gate in the first clock after it
    # and one in the second clock after the next reset
    case = Case("reset_gate_fall", lanes, seed=22)
    words, _ = case.wedge_samples(track=23, wedge_no=9)
    case.play(words[:len(words) // 3], gap=0)
    case.reset(2)
    case.play(case.wedge_samples(track=24, wedge_no=10)[0])
    case.reset(2)
    case.idle(1)
    case.play(case.wedge_samples(track=25, wedge_no=11)[0])

    def check(case=case):
        expect([r["track"] for _, r in case.unit.results] == [25], "reset_gate_fall: results")
    out.append((case, check))

    # Result held by a crossing that stays busy after the previous send, a gate while it
    # waits, then a reset and a wedge
    case = Case("reset_result_waiting", lanes, seed=23)
    start = case.clock
    case.play(case.wedge_samples(track=25, wedge_no=11)[0])
    case.play(case.wedge_samples(track=26, wedge_no=12)[0], gap=70)
    early = case.play(case.wedge_samples(track=27, wedge_no=13)[0], gap=20)
    case.force_busy(start, case.clock - start)
    case.reset(3)
    case.idle(1)
    after = case.play(case.wedge_samples(track=28, wedge_no=14)[0])

    def check(case=case, early=early, after=after):
        expect(all(c0 != early + RISE_CLOCKS for c0, _ in case.unit.wedges),
               "reset_result_waiting: taken")
        expect([r["track"] for _, r in case.unit.results] == [25, 26, 28],
               "reset_result_waiting: results")
        expect(sum(case.run_sends[:after]) == 1, "reset_result_waiting: held result sent")
    out.append((case, check))
    out += case_reset_rises(lanes)
    return out


def ignored_rises(case):
    """Port clocks of gate rises that the reset rule of the interface chapter ignores.

    After a reset the servo gate is taken only once it has been low at the pin in a clock
    from two clocks before the release of host_in_reset on, and from the release of the
    channel core's reset on, because the synchronizer's stages leave that reset high.
    """
    rst_n, gate, host = case.rows["rst_n"], case.rows["gate"], case.rows["host"]
    count = len(gate)
    # The release of host_in_reset that ends the interval holding or preceding each clock
    release = [None] * count
    upcoming = None
    for t in range(count - 1, -1, -1):
        if host[t] and (t + 1 == count or not host[t + 1]):
            upcoming = t + 1
        release[t] = upcoming if host[t] else None
    ignored = []
    core_release = 0
    host_release = None
    for t in range(1, count):
        if not rst_n[t - 1]:
            core_release = t
        if host[t - 1] and not host[t]:
            host_release = t
        armed_from = core_release
        ending = release[t] if host[t] else host_release
        if ending is not None:
            armed_from = max(armed_from, ending - 2)
        rise = gate[t] and not gate[t - 1]
        if rise and (not rst_n[t] or t - 1 < armed_from):
            ignored.append(t)
    return ignored


def case_reset_rises(lanes):
    """The servo gate held high through resets, and rising in each of the first clocks after
    them, with the set valid throughout, then falling and rising again.

    A channel reset holds host_in_reset a few clocks past the core's release, as the
    crossings do, the host reset state holds it long after a short core reset, and a bare
    core reset leaves it low. The expected outcome of each rise comes from the reset rule
    of the interface chapter, the results from the model.
    """
    out = []
    for name, core, past in (("channel", 3, 4), ("host", 3, 24), ("core", 3, 0)):
        case = Case(f"reset_{name}_gate", lanes, seed=70 + past)

        def words(track, case=case):
            return case.wedge_samples(track=track, wedge_no=track & 0xFF)[0]

        def reset(gate_high, case=case, core=core, past=past):
            for n in range(core + past):
                case.push(rst_n=int(n >= core), gate=gate_high, host=int(past > 0))

        case.play(words(31))
        cut = words(32)
        case.play(cut[:len(cut) // 2], gap=0)
        reset(1)
        plan = [(case.play(words(33)), None), (case.play(words(34)), 34)]
        reset(1)
        plan.append((case.play(words(35)), None))
        plan.append((case.play(words(36)), 36))
        for delay in sorted(set(range(-2, 3)) | ({past - 2, past - 1, past, past + 1}
                                                   if past else set())):
            # Rise delay clocks after the core's release, inside the reset when negative
            start = case.clock
            for n in range(core + past):
                case.push(rst_n=int(n >= core), gate=int(n >= core + delay), host=int(past > 0))
            case.idle(max(delay - past, 0))
            plan.append((start + core + delay, 40 + delay + 2))
            case.play(words(40 + delay + 2))
            plan.append((case.play(words(50 + delay + 2)), 50 + delay + 2))

        def check(case=case, plan=plan):
            ignored = ignored_rises(case)
            taken = {c0 - RISE_CLOCKS: wedge for c0, wedge in case.unit.wedges}
            tracks = [r["track"] for _, r in case.unit.results]
            expect(31 in tracks and 32 not in tracks, f"{case.name}: wedge before the reset")
            for t in ignored:
                expect(t not in taken, f"{case.name}: gate rising in clock {t} taken")
            outcome = []
            for first, track in plan:
                held = case.rows["gate"][first - 1] == 1
                if track is None or held or first in ignored:
                    expect(first not in taken, f"{case.name}: gate of clock {first} taken")
                    outcome.append(0)
                    continue
                wedge = taken.get(first)
                expect(wedge is not None and wedge.result["status"] == srv_model.SRV_OK
                       and wedge.result["track"] == track,
                       f"{case.name}: wedge {track} after a reset not decoded")
                outcome.append(1)
            RESET_RISES[(lanes, case.name)] = outcome
        out.append((case, check))
    return out


def case_same_clock(lanes):
    """Burst windows whose first samples come in the clock that closes the one before, which
    only the large build reaches at 4 samples per servo bit."""
    out = []
    plans = (("burst_gap0", {"burst_gap": 0, "burst_edge": 1, "burst_len": 16},
              {"start": -0.7}, "next burst window begins in a close clock"),
             ("burst_gap1", {"burst_gap": 1, "burst_edge": 1, "burst_len": 16},
              {"start": -0.7}, "next burst window begins in a close clock"))
    for name, fmt, wave, event in plans:
        case = Case(name, lanes, fmt=fmt, seed=25)
        first, _ = case.wedge(track=5, wedge_no=3, **wave)

        def check(case=case, first=first, event=event):
            wedge = result_of(case, first)
            expect(lanes != 8 or event in wedge.events, f"{case.name}: {event} not reached")
        out.append((case, check))
    return out


def case_zero_sum(lanes):
    """Track and wedge symbols whose every sample is 0, so that a sum of exactly 0 decides 0."""
    case = Case("zero_sum", lanes, seed=26)
    plan = []
    for n, (track, wedge_no) in enumerate(((0x5555, 0xFF), (0x0F0F, 0x81))):
        words, _ = case.wedge_samples(track=track, wedge_no=wedge_no, start=-0.4 - 0.3 * n)
        gate = np.ones(len(words), dtype=np.int64)
        probe = srv_model.Wedge(case.fmt, case.step, lanes, words, gate)
        align, m_sam = probe.align, probe.sam["m"]
        gray = srv_wedge.gray(track)
        width = case.fmt["track_bits"]
        track_symbol = next(i for i in range(width) if (gray >> (width - 1 - i)) & 1)
        wedge_symbol = case.fmt["wedge_bits"] - 1
        symbols = (m_sam + 1 + track_symbol, m_sam + 1 + width + wedge_symbol)
        index = ((probe.qpos - align * (1 << 16)) & srv_model.POS_MASK) >> 17
        flat = words.reshape(-1).copy()
        flat[np.isin(index, symbols)] = 0
        trial = srv_model.Wedge(case.fmt, case.step, lanes, flat.reshape(-1, lanes), gate)
        dec = trial.decisions
        for m in symbols:
            expect(dec["sums"][m - dec["first"] - 1] == 0, "zero_sum: sum not zero")
        plan.append((case.play(flat.reshape(-1, lanes)), track, wedge_no))

    def check():
        for first, track, wedge_no in plan:
            res = result_of(case, first).result
            expect(res["status"] == srv_model.SRV_OK and res["track"] != track
                   and res["wedge"] == wedge_no - 1, "zero_sum: zero sums not decided 0")
    return [(case, check)]


def case_burst_a_start(lanes):
    """Burst A's window at the 20 servo bits after the SAM that the rule asks for, and at 14,
    which breaks the rule, so that the window is set after its first samples have passed."""
    out = []
    for name, fmt in (("burst_a_at_rule", {"track_bits": 6, "wedge_bits": 2, "burst_gap": 2,
                                           "burst_edge": 2}),
                      ("burst_a_late_set", {"track_bits": 4, "wedge_bits": 0, "burst_gap": 4,
                                            "burst_edge": 2})):
        case = Case(name, lanes, fmt=fmt, seed=27)
        plan = [case.wedge(track=9, wedge_no=1, start=start)[0] for start in (-0.2, -0.7, 0.3)]

        def check(case=case, plan=plan):
            for first in plan:
                expect(result_of(case, first).result["status"] == srv_model.SRV_OK,
                       f"{case.name}: not OK")
        out.append((case, check))
    return out


def case_shortest_preamble(lanes):
    """The shortest preamble the rule allows, pre_len 30 with srv_settle 12, srv_dft_len 12
    and srv_sam_window 5, and the SAM at each of its three places, so that the earliest
    candidate starts 2 servo bits after the DFT window."""
    fmt = {"pre_len": 30, "settle": 12, "dft_len": 12, "sam_window": 5}
    case = Case("shortest_preamble", lanes, fmt=fmt, seed=28)
    plan = []
    for shift in (-4, 0, 4):
        for start in (-0.1, -0.5, -0.9):
            plan.append((case.wedge(track=3, wedge_no=2, pre_bits=30 + shift, start=start)[0],
                         30 + shift))

    # Two servo bits below the rule, where the earliest candidate begins at the window's end
    below = Case("preamble_below_rule", lanes, fmt=dict(fmt, pre_len=28), seed=29)
    plan_below = []
    for start in (-0.1, -0.5, -0.9):
        plan_below.append((below.wedge(track=3, wedge_no=2, pre_bits=24, start=start)[0], 24))

    # The same with beta 0, so that lane 0 of the first delayed clock lies just before the
    # SAM's first servo bit in the large build at 4 samples per servo bit
    probe_case = Case("probe", lanes, fmt=dict(fmt, pre_len=28))
    words, _ = probe_case.wedge_samples(track=3, wedge_no=2, pre_bits=24, start=-0.05)
    angle = srv_model.Wedge(probe_case.fmt, probe_case.step, lanes, words,
                            np.ones(len(words), dtype=np.int64)).pre["angle"]
    exact = Case("preamble_below_rule_beta0", lanes, fmt=dict(fmt, pre_len=28, phase_ofs=angle),
                 seed=30)
    plan_exact = [(exact.play(words), 24)]

    def check(which, steps, any_status=False):
        for first, place in steps:
            res = result_of(which, first).result
            if any_status and res["status"] == srv_model.SRV_SAM_MISSED:
                continue
            expect(res["status"] == srv_model.SRV_OK and res["sam_pos"] == place,
                   f"{which.name}: SAM at {place} not found")

    return [(case, lambda: check(case, plan)),
            (below, lambda: check(below, plan_below, any_status=True)),
            (exact, lambda: check(exact, plan_exact, any_status=True))]


def case_quick_gates(lanes):
    """Gates that rise in the first clocks in which the unit is idle again, after an OK wedge,
    a missed SAM (which ends the wedge while the delay line still holds its samples) and a
    gate drop, so that nothing of the previous wedge may reach the next."""
    out = []
    for name, first_wave, first_gate in (("quick_after_ok", {}, None),
                                         ("quick_after_miss", {"pre_bits": 80}, None),
                                         ("quick_after_drop", {}, 40)):
        # The gate reaches the unit three clocks after the pin, so the rise four clocks
        # before the first window with an idle clock lands in the unit's first idle clock
        for delay in (-1, 0, -4):
            gap = None
            for trial_gap in range(2, 200):
                case = Case(f"{name}_{delay + 1}", lanes, seed=31)
                case.wedge(track=70, wedge_no=7, gap=trial_gap, gate_clocks=first_gate,
                           **first_wave)
                second = case.clock
                case.wedge(track=71, wedge_no=8, start=-0.6)
                case.run()
                idle = [t for t in range(second - trial_gap, second)
                        if case.unit_idle(t)]
                if idle:
                    gap = trial_gap + delay
                    break
            expect(gap is not None, f"{name}: unit never idle")
            label = f"{name}_first" if delay == -4 else f"{name}_{delay + 1}"
            case = Case(label, lanes, seed=31)
            case.wedge(track=70, wedge_no=7, gap=gap, gate_clocks=first_gate, **first_wave)
            second = case.clock
            case.wedge(track=71, wedge_no=8, start=-0.6)

            def check(case=case, second=second):
                res = result_of(case, second).result
                expect(res["status"] == srv_model.SRV_OK and res["track"] == 71,
                       f"{case.name}: second wedge wrong")
            out.append((case, check))
    return out


def case_noisy(lanes, rate):
    case = Case(f"noisy_{rate.replace('/', '_')}", lanes, rate=rate, seed=24)
    plan = []
    for n, (offset, start, ppm) in enumerate(((0.1, -0.4, 150.0), (0.9, 0.3, -200.0),
                                              (0.05, -0.9, 60.0))):
        track = 4321 + 3 * n
        first, _ = case.wedge(track=track, wedge_no=100 + n, offset=offset, start=start, ppm=ppm,
                              snr_db=SNR_DB, seed=240 + n + 10 * lanes)
        plan.append((first, track + (offset > 0.5), 100 + n))

    def check():
        for first, track, wedge_no in plan:
            res = result_of(case, first).result
            expect(res["status"] == srv_model.SRV_OK and res["track"] == track
                   and res["wedge"] == wedge_no, f"{case.name}: wedge decoded wrongly")
    return [(case, check)]


def build_cases(lanes):
    cases = []
    for rate in ("4", "16/3", "8", "16", "6.7"):
        cases.append(case_nco(lanes, rate))
    cases += case_sam_places(lanes)
    cases += case_gate_placement(lanes)
    cases += case_sam_tol(lanes)
    cases += case_wrong_sams(lanes)
    cases += case_weak_edges(lanes)
    cases.append(case_gray(lanes))
    for rate in ("4", "16/3"):
        cases += case_burst_edges(lanes, rate)
    cases += case_octants(lanes)
    cases += case_drops(lanes)
    cases += case_drops_after(lanes)
    cases += case_gates(lanes)
    cases += case_resets(lanes)
    cases += case_same_clock(lanes)
    cases += case_zero_sum(lanes)
    cases += case_burst_a_start(lanes)
    cases += case_shortest_preamble(lanes)
    cases += case_quick_gates(lanes)
    for rate in ("4", "16/3", "16"):
        cases += case_noisy(lanes, rate)
    return cases


def write_builds(tag, build_cases_of):
    """Model every case of both builds and write one file a build into the folder named
    on the command line."""
    if len(sys.argv) != 2:
        print(__doc__)
        return 2
    out = pathlib.Path(sys.argv[1])
    out.mkdir(parents=True, exist_ok=True)
    for build, lanes in BUILDS:
        print(f"{tag}: modelling the {build} build, {lanes} lanes", flush=True)
        lines = []
        cases = build_cases_of(lanes)
        total = 0
        for case, check in cases:
            text, sends = case.text()
            check()
            lines += text
            total += len(text) - 4
            print(f"{tag}: {build} {case.name}: {len(text) - 4} clocks, {sends} results, "
                  f"{len(case.unit.wedges)} wedges taken", flush=True)
        events = {}
        for case, _ in cases:
            for _, wedge in case.unit.wedges:
                for event in wedge.events:
                    events[event] = events.get(event, 0) + 1
            for _, res in case.unit.results:
                key = f"result status {res['status']} valid {res['valid']:02x}"
                events[key] = events.get(key, 0) + 1
        for event in sorted(events):
            print(f"{tag}: {build}: {event}: {events[event]} wedges", flush=True)
        for (case_lanes, name), rises in sorted(RESET_RISES.items()):
            if case_lanes == lanes:
                print(f"{tag}: {build} {name}: gates taken in order: {rises}", flush=True)
        pathlib.Path(out / f"srv_{build}.txt").write_text("\n".join(lines) + "\n")
        print(f"{tag}: {build}: {len(cases)} cases, {total} clocks", flush=True)
    print(f"{tag}: wrote {out}")
    return 0


if __name__ == "__main__":
    sys.exit(write_builds("srv_vectors", build_cases))
