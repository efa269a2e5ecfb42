#!/usr/bin/env python3
"""Vector cases of the servo demodulator for tb_srv, both builds, from the model of dsg_srv.

Usage: srv_vectors.py VEC_DIR
Writes srv_large.txt and srv_small.txt. Each case is three header lines, one line a
clock and a closing line:

  case <name> <clocks> <results>
  fmt <pre_len> <settle> <dft_len> <sam> <sam_len> <sam_window> <sam_tol> <track_bits>
      <wedge_bits> <burst_len> <burst_gap> <burst_edge> <phase_ofs> <gain> <step>
  tpl <template>
  <inputs> <samples> <expect> [<result>]
  done

The fmt line is one line in the file, all decimal. tpl is 64 hexadecimal digits, entry
t at bits 8t+7..8t. inputs is two hexadecimal digits: rst_n, srv_gate, srv_gate_next,
set_valid, acq_idle, wr_idle, dfe_valid and res_busy from bit 0 up. samples holds the L
lanes of dfe_sample, lane l at bits 8l+7..8l. expect is one hexadecimal digit: srv_hold,
srv_idle and res_send from bit 0 up, the unit's outputs in that clock. In a clock with
res_send high the line ends with the packed dsg_srv_result_t that res must carry. The
testbench drives a case's format and step in every clock of it. res_busy is the model's
stand-in for the crossing: high from the clock after each send for ROUND_TRIP clocks and
then for as long as a case forces it, and low in reset. Every case begins with the reset
low.
"""

import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
import srv_model  # noqa: E402
import srv_wedge  # noqa: E402

BUILDS = (("large", 8), ("small", 4))
ROUND_TRIP = 7
RESET_CLOCKS = 3
LEAD_CLOCKS = 8
GAP_CLOCKS = 100
IDLE_NOISE = 6
PEAK = 40.0
SNR_DB = 21.0
FMT_KEYS = ("pre_len", "settle", "dft_len", "sam", "sam_len", "sam_window", "sam_tol",
            "track_bits", "wedge_bits", "burst_len", "burst_gap", "burst_edge", "phase_ofs",
            "gain")
# Ratios of samples per servo bit and their steps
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
        self.rows = {key: [] for key in ("rst_n", "gate", "set_valid", "acq_idle", "wr_idle")}
        self.samples = []
        self.forced = set()
        self.notes = []
        self.reset(RESET_CLOCKS)
        self.idle(LEAD_CLOCKS)

    @property
    def clock(self):
        return len(self.samples)

    def push(self, rst_n=1, gate=0, set_valid=1, acq_idle=1, wr_idle=1, word=None):
        for key, value in (("rst_n", rst_n), ("gate", gate), ("set_valid", set_valid),
                           ("acq_idle", acq_idle), ("wr_idle", wr_idle)):
            self.rows[key].append(int(value))
        if word is None:
            word = self.rng.integers(-IDLE_NOISE, IDLE_NOISE + 1, self.lanes)
        self.samples.append(np.asarray(word, dtype=np.int64))

    def reset(self, clocks, gate=0):
        for _ in range(clocks):
            self.push(rst_n=0, gate=gate)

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
        """Raise the gate over the words; gate_clocks drops it early.

        rise and after are dicts of input levels for the rise clock and for every later
        clock of the wedge (acq_idle, wr_idle, set_valid).
        """
        first = self.clock
        count = len(words) if gate_clocks is None else gate_clocks
        for j, word in enumerate(words):
            levels = dict(rise or {}) if j == 0 else dict(after or {})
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
        """Run the model over the case; returns one tuple a clock."""
        count = self.clock
        gate = np.array(self.rows["gate"] + [0], dtype=np.int64)
        samples = np.array(self.samples, dtype=np.int64)
        unit = srv_model.Unit(self.lanes)
        last_send = None
        self.idle_at = []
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
                      "gate_next": int(gate[t + 1]), "set_valid": self.rows["set_valid"][t],
                      "acq_idle": self.rows["acq_idle"][t], "wr_idle": self.rows["wr_idle"][t],
                      "res_busy": busy, "fmt": self.fmt, "step": self.step}
            out = unit.step(t, inputs, lambda c0: (samples[c0:], gate[c0:count]))
            if out["send"]:
                last_send = t
            self.idle_at.append(out["idle"])
            valid = int(bool(gate[t]) or t % 3 == 0)
            lines.append((inputs, valid, samples[t], out))
        self.unit = unit
        return lines

    def unit_idle(self, t):
        return bool(self.idle_at[t])

    def text(self):
        lines = self.run()
        self.run_sends = [line[3]["send"] for line in lines]
        sends = sum(1 for line in lines if line[3]["send"])
        fmt = self.fmt
        out = [f"case {self.name} {len(lines)} {sends}",
               "fmt " + " ".join(str(int(fmt[key])) for key in FMT_KEYS) + f" {self.step}",
               "tpl " + pack(fmt["template"], 8)]
        for inputs, valid, word, result in lines:
            bits = (inputs["rst_n"], inputs["gate"], inputs["gate_next"], inputs["set_valid"],
                    inputs["acq_idle"], inputs["wr_idle"], valid, inputs["res_busy"])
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
        if c0 == first:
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


def case_sam_edges(lanes):
    """SAM at both edges of its window and one servo bit beyond each, both alignments."""
    fmt = {"pre_len": 80, "sam_window": 7}
    case = Case("sam_edges", lanes, fmt=fmt, seed=12)
    place, window = fmt["pre_len"], fmt["sam_window"]
    plan = []
    for shift in (-window, window, -window - 1, window + 1, -window + 1, window - 1):
        first, _ = case.wedge(track=300 + shift, wedge_no=5, pre_bits=place + shift,
                              start=-0.3)
        plan.append((first, shift))

    def check():
        for first, shift in plan:
            res = result_of(case, first).result
            if abs(shift) <= window:
                expect(res["status"] == srv_model.SRV_OK and res["sam_pos"] == place + shift,
                       f"sam_edges: shift {shift} not found at {place + shift}")
            else:
                expect(res["status"] != srv_model.SRV_OK or res["sam_pos"] != place + shift,
                       f"sam_edges: shift {shift} found outside the window")
        expect({(place + s) % 2 for _, s in plan} == {0, 1}, "sam_edges: one alignment only")
    return case, check


def case_sam_tol(lanes):
    """Written SAMs with symbol errors against tolerances 0 to 3, one format a case."""
    out = []
    for tol, errors in ((0, 0), (0, 1), (1, 1), (1, 2), (2, 2), (3, 3), (3, 4)):
        # A window of 8 takes the preamble's end for the default SAM at two errors or more,
        # and three errors need the 16-symbol SAM
        fmt = {"sam_tol": tol, "sam_window": 8 if tol < 2 else 3}
        if tol == 3:
            fmt.update(sam=0xE5B4, sam_len=16)
        sam = fmt.get("sam", srv_model.DEFAULT_FMT["sam"])
        for bit in (1, 4, 6, 2, 11)[:errors]:
            sam ^= 1 << bit
        case = Case(f"sam_tol{tol}_err{errors}", lanes, fmt=fmt, seed=14 + tol)
        first, _ = case.wedge(track=77, wedge_no=3, sam=sam)

        def check(case=case, first=first, tol=tol, errors=errors):
            res = result_of(case, first).result
            found = res["status"] == srv_model.SRV_OK and res["sam_pos"] == case.fmt["pre_len"]
            expect(found == (errors <= tol), f"{case.name}: SAM found is {found}")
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
        fmt = dict(probe_case.fmt, phase_ofs=(angle - shift) & 0xFFFF)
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


def solve_boundary(x, coef):
    """Change x by a few codes so that sum(x coef) is exactly zero."""
    x = x.copy()
    residual = int(np.sum(x * coef))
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
            expect(any(t == first and r["status"] == srv_model.SRV_REFUSED
                       for t, r in case.unit.results), "gate_rules: gate not refused")
        for first in (ignored, ignored_both):
            expect(all(c0 != first for c0, _ in case.unit.wedges)
                   and all(t != first for t, _ in case.unit.results), "gate_rules: gate taken")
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
        expect(all(c0 != early for c0, _ in case.unit.wedges), "reset_result_waiting: taken")
        expect([r["track"] for _, r in case.unit.results] == [25, 26, 28],
               "reset_result_waiting: results")
        expect(sum(case.run_sends[:after]) == 1, "reset_result_waiting: held result sent")
    out.append((case, check))
    return out


def case_same_clock(lanes):
    """Events that need two servo bits in a clock, which only the large build reaches at 4
    samples per servo bit: SAM hits at both alignments in one clock, a hit beside a
    candidate past the window, and a burst window whose first samples come in the clock
    that closes the one before."""
    out = []
    plans = (("sam_both_alignments", {"sam": 9, "sam_tol": 3, "sam_window": 15, "pre_len": 80},
              {"start": -0.8}, "SAM hit at both alignments in one clock"),
             ("sam_hit_past_7", {"sam_window": 7, "pre_len": 80},
              {"start": -0.95, "pre_bits": 87}, "SAM hit beside a candidate past the window"),
             ("sam_hit_past_6", {"sam_window": 6, "pre_len": 80},
              {"start": -0.7, "pre_bits": 86}, "SAM hit beside a candidate past the window"),
             ("burst_gap0", {"burst_gap": 0, "burst_edge": 1, "burst_len": 16},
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
        align, m_sam = probe.sam["align"], probe.sam["m"]
        gray = srv_wedge.gray(track)
        width = case.fmt["track_bits"]
        track_symbol = next(i for i in range(width) if (gray >> (width - 1 - i)) & 1)
        wedge_symbol = case.fmt["wedge_bits"] - 1
        symbols = (m_sam + 1 + track_symbol, m_sam + 1 + width + wedge_symbol)
        index = ((probe.qpos - align * (1 << 16)) & srv_model.POS_MASK) >> 17
        flat = words.reshape(-1).copy()
        flat[np.isin(index, symbols)] = 0
        trial = srv_model.Wedge(case.fmt, case.step, lanes, flat.reshape(-1, lanes), gate)
        dec = trial.decisions[align]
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
    """The shortest preamble the rule allows, pre_len 32 with srv_settle 10, srv_dft_len 16
    and srv_sam_window 4, and SAMs written at both edges of the window, so that the first
    SAM symbol starts 2 servo bits after the DFT window."""
    fmt = {"pre_len": 32, "settle": 10, "dft_len": 16, "sam_window": 4}
    case = Case("shortest_preamble", lanes, fmt=fmt, seed=28)
    plan = []
    for shift in (-4, -3, 4):
        for start in (-0.1, -0.5, -0.9):
            plan.append((case.wedge(track=3, wedge_no=2, pre_bits=32 + shift, start=start)[0],
                         32 + shift))

    # Two servo bits below the rule, so that the SAM's first symbol is the one after the
    # symbol of the first delayed clock
    below = Case("preamble_below_rule", lanes, fmt=dict(fmt, pre_len=30), seed=29)
    plan_below = []
    for start in (-0.1, -0.5, -0.9):
        plan_below.append((below.wedge(track=3, wedge_no=2, pre_bits=26, start=start)[0], 26))

    # The same with beta 0, so that lane 0 of the first delayed clock lies on the SAM's
    # first servo bit in the large build at 4 samples per servo bit
    probe_case = Case("probe", lanes, fmt=dict(fmt, pre_len=30))
    words, _ = probe_case.wedge_samples(track=3, wedge_no=2, pre_bits=26, start=-0.05)
    angle = srv_model.Wedge(probe_case.fmt, probe_case.step, lanes, words,
                            np.ones(len(words), dtype=np.int64)).pre["angle"]
    exact = Case("preamble_below_rule_beta0", lanes, fmt=dict(fmt, pre_len=30, phase_ofs=angle),
                 seed=30)
    plan_exact = [(exact.play(words), 26)]

    def check(which, steps):
        for first, place in steps:
            res = result_of(which, first).result
            expect(res["status"] == srv_model.SRV_OK and res["sam_pos"] == place,
                   f"{which.name}: SAM at {place} not found")
    return [(case, lambda: check(case, plan)), (below, lambda: check(below, plan_below)),
            (exact, lambda: check(exact, plan_exact))]


def case_quick_gates(lanes):
    """Gates that rise in the first clocks in which the unit is idle again, after an OK wedge,
    a missed SAM (which ends the wedge while the delay line still holds its samples) and a
    gate drop, so that nothing of the previous wedge may reach the next."""
    out = []
    for name, first_wave, first_gate in (("quick_after_ok", {}, None),
                                         ("quick_after_miss", {"pre_bits": 80}, None),
                                         ("quick_after_drop", {}, 40)):
        for delay in (-1, 0):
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
            case = Case(f"{name}_{delay + 1}", lanes, seed=31)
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
    cases.append(case_sam_edges(lanes))
    cases += case_sam_tol(lanes)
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
        pathlib.Path(out / f"srv_{build}.txt").write_text("\n".join(lines) + "\n")
        print(f"{tag}: {build}: {len(cases)} cases, {total} clocks", flush=True)
    print(f"{tag}: wrote {out}")
    return 0


if __name__ == "__main__":
    sys.exit(write_builds("srv_vectors", build_cases))
