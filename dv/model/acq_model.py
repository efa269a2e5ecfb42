"""Bit-exact per-clock model of dsg_tim, dsg_agc and dsg_acq."""

import functools

import numpy as np

from model import eq_model
from model.eq_model import LoopControl, sat

# Tables of the acquisition chapter, computed from their definitions
LT = [int(np.round(128 * np.log2(1 + (2 * f + 1) / 128))) for f in range(64)]
ATAN = [int(np.round(np.arctan(2.0 ** (-k / 32)) * 256 / np.pi)) for k in range(256)]

PHASE_ACC_W = 19
PHASE_FRAC = 12
GAIN_ACC_W = 20
FREQ_W = 16
STEP_LIMIT = 63 << PHASE_FRAC
EN_DELAY = 10
# Stages of the sync latency: port to dfe_sample and dfe_sample to the eq output, less the
# gate synchronizer and the sequencer's gate register
PORT_TO_DFE = 2
DFE_TO_EQ = 4
GATE_SYNC = 2
GATE_REGISTER = 1
# Clocks from the eq clock of a window's last position to the sequencer's decision
DECISION_DELAY = 5

# Sequencer states
IDLE, OPEN, ANSWER, TONE, SETTLE, SEARCH, WAIT, DATA = range(8)
STATE_NAMES = ("IDLE", "OPEN", "ANSWER", "TONE", "SETTLE", "SEARCH", "WAIT", "DATA")

END_OK, END_NO_TONE, END_SYNC_TIMEOUT, END_GATE_DROP, END_NO_ZONE = 0, 1, 2, 3, 4
END_NO_SLOT, END_RECLAIMED, END_ABORTED, END_SERVO = 5, 6, 7, 8

CODEWORD_BITS = 36864
POST_BITS = 64


def log_code(x):
    """LOG(x) of an unsigned x >= 1, log2 in 1/128 octave, from the leading one and LT."""
    e = x.bit_length() - 1
    scaled = x >> (e - 6) if e >= 6 else x << (6 - e)
    return 128 * e + LT[scaled - 64]


def phi(x, y):
    """Angle of (x, y) modulo 90 degrees, in codes 0..127."""
    ax, ay = abs(x), abs(y)
    same = (x > 0 and y >= 0) or (x < 0 and y <= 0)
    u, v = (ax, ay) if same else (ay, ax)
    if u == 0 or v == 0:
        return 0
    k = min((abs(log_code(u) - log_code(v)) + 2) >> 2, 255)
    return ATAN[k] if log_code(v) < log_code(u) else (128 - ATAN[k]) % 128


def wrap_signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def preamble_levels(zone):
    return list(target_preamble(zone["g0"], zone["g1"], zone["g2"]))


@functools.lru_cache(maxsize=None)
def target_preamble(g0, g1, g2):
    return tuple(eq_model.target_level(g0, g1, g2, bits) for bits in
                 ((0, 0, 1), (0, 1, 1), (1, 1, 0), (1, 0, 0)))


def tap_vector(zone, taps):
    h = [wrap_signed(v, 10) for v in zone["tap_init"][:taps]]
    xh = sum(h[n] for n in range(taps) if n % 4 == 0) - sum(h[n] for n in range(taps) if n % 4 == 2)
    yh = sum(h[n] for n in range(taps) if n % 4 == 3) - sum(h[n] for n in range(taps) if n % 4 == 1)
    return xh, yh


def phase_reference(zone, taps):
    return target_phase(zone["g0"], zone["g1"], zone["g2"], tuple(zone["tap_init"][:taps]), taps)


# Keep each set's reference, which the timing loop asks for in every clock
@functools.lru_cache(maxsize=None)
def target_phase(g0, g1, g2, tap_init, taps):
    target = phi(g0 - g1 - g2, g2 - g0 - g1)
    return (target - phi(*tap_vector({"tap_init": tap_init}, taps))) % 128


def toward(value, target):
    """A load of the phase: the change taken the short way and clamped to 63 codes."""
    delta = (target - value) % (1 << PHASE_ACC_W)
    if delta >= 1 << (PHASE_ACC_W - 1):
        delta -= 1 << PHASE_ACC_W
    delta = min(max(delta, -STEP_LIMIT), STEP_LIMIT)
    return (value + delta) % (1 << PHASE_ACC_W)


def loop_enable(ctl, control, eq_valid, ta_active, wait=0):
    return int(bool(eq_valid and ctl.gate and control.started
                    and control.gear_count >= EN_DELAY + wait and not ctl.hold
                    and not ta_active))


class Correlator:
    """Preamble correlator and tone detector on the port samples."""

    def __init__(self, lanes):
        self.lanes = lanes
        self.window = 32 // lanes
        self.port = None
        self.history = [(0, 0, 0, 0, 0)] * (self.window + 1)
        self.sums = (0, 0, 0, 0, 0, 0, 0)
        self.corr = {"valid": 0, "tone": 0, "whole": 0, "in_phase": 0, "quadrature": 0}

    def step(self, adc_valid, adc_sample):
        # corr from the window sums
        i_sum, q_sum, s_sum, valid, i_oldest, q_oldest, guard = self.sums
        tone = int(bool(valid and s_sum >= 64 and 4 * (abs(i_sum) + abs(q_sum)) >= 3 * s_sum))
        spread = abs(self.window * i_oldest - i_sum) + abs(self.window * q_oldest - q_sum)
        whole = int(bool(valid and 2 * spread <= s_sum and 64 * guard >= 3 * s_sum))
        new_corr = {"valid": valid, "tone": tone, "whole": whole, "in_phase": i_sum,
                    "quadrature": q_sum}

        # Window sums over the last W partials, their oldest, and the edge of the clock before
        in_phase, quadrature, magnitude, _, valid = zip(*self.history[1:])
        self.sums = (sum(in_phase), sum(quadrature), sum(magnitude), int(all(valid)),
                     in_phase[0], quadrature[0], self.history[0][3])

        # Partial sums of the port register, lanes taken by their place in the 1100 period
        if self.port is not None:
            v, x = self.port
            pi = sum(x[0::4]) - sum(x[2::4])
            pq = sum(x[3::4]) - sum(x[1::4])
            pa = sum(abs(s) for s in x)
            pg = sum(abs(s) for s in x[-4:])
            self.history = self.history[1:] + [(pi, pq, pa, pg, v)]
        self.port = (adc_valid, list(adc_sample))
        self.corr = new_corr


class Tim:
    """dsg_tim: correlator, zero-phase start and the second-order timing loop."""

    def __init__(self, cfg):
        self.lanes = cfg["lanes"]
        self.taps = cfg["taps"]
        self.ctl = LoopControl()
        self.correlator = Correlator(self.lanes)
        self.ref_hist = [0, 0, 0, 0]
        self.phase_acc = 0
        self.freq = 0
        self.saved_phase = 0
        self.saved_freq = 0
        self.uv_q = None
        self.phi_q = None
        self.start_q = 0
        self.last_y = 0
        self.last_r = 0
        self.last_mark = 0
        self.ted_pipe = [None, None, None]
        self.events = []
        self.clock = 0

    def outputs(self):
        return {"corr": dict(self.correlator.corr),
                "fe_phase": self.phase_acc >> PHASE_FRAC}

    def step(self, zone, set_load, ctl, ta_active, adc_valid, adc_sample, eq, srv_hold=0,
             wait=0):
        t = self.clock
        if set_load or ctl.restore:
            self.events.append(t)
        corr = self.correlator.corr

        # Phase step: stp in the clock after the start
        step = 0
        if self.phi_q is not None:
            phi_meas = self.phi_q
            phi_target = self.ref_hist[3]
            d = ((phi_target - phi_meas) % 128)
            d = d - 128 if d >= 64 else d
            step = max(d, -63)
        stp = self.start_q

        # Write: ted from eq clock t-3
        ted_stage = self.ted_pipe[2]
        upd, p, i = 0, 0, 0
        if ted_stage is not None:
            ted, en, gear, err_clock = ted_stage
            live = not any(err_clock <= e <= t for e in self.events)
            if en and live:
                upd = 1
                kp = zone["tim_kp_trk"] if gear else zone["tim_kp_acq"]
                ki = zone["tim_ki_trk"] if gear else zone["tim_ki_acq"]
                p = (ted << 8) >> kp
                half = 0 if ki == 0 else (1 << (ki - 1)) - (1 if ted < 0 else 0)
                i = (ted + half) >> ki
        run = int(bool(ctl.gate and self.ctl.started))
        delta = run * self.freq + upd * p + stp * step * (1 << PHASE_FRAC)
        delta = min(max(delta, -STEP_LIMIT), STEP_LIMIT)
        new_phase = (self.phase_acc + delta) % (1 << PHASE_ACC_W)
        new_freq = sat(self.freq + i, FREQ_W) if upd else self.freq

        # Carry-over, with both accumulators held through a servo wedge
        if srv_hold and not set_load:
            pass
        elif set_load:
            self.phase_acc = toward(self.phase_acc, 0)
            self.freq = wrap_signed(zone["tim_freq"], FREQ_W)
            self.saved_phase = 0
            self.saved_freq = self.freq
        elif ctl.restore:
            self.phase_acc = toward(self.phase_acc, self.saved_phase)
            self.freq = self.saved_freq
        else:
            if self.ctl.rise(ctl):
                self.saved_phase = self.phase_acc
                self.saved_freq = self.freq
            self.phase_acc = new_phase
            self.freq = new_freq

        # Mueller-Muller pipeline: products of clock t-1, ted of clock t-2
        stage2 = None
        if self.ted_pipe[1] is not None:
            products, en, gear, err_clock = self.ted_pipe[1]
            stage2 = (sum(products), en, gear, err_clock)
        stage1 = None
        if self.ted_pipe[0] is not None:
            ys, rs, marks, en, gear, err_clock = self.ted_pipe[0]
            products = []
            for lane in range(1, len(ys)):
                marked = marks[lane] or marks[lane - 1]
                products.append(0 if marked else ys[lane] * rs[lane - 1] - ys[lane - 1] * rs[lane])
            stage1 = (products, en, gear, err_clock)
        en = loop_enable(ctl, self.ctl, eq["eq_valid"], ta_active, wait)
        gear = int(self.ctl.gear_count >= zone["tim_gear"])
        stage0 = None
        if eq["eq_valid"]:
            ys = [self.last_y] + list(eq["eq_sample"])
            rs = [self.last_r] + [y - e for y, e in zip(eq["eq_sample"], eq["eq_err"])]
            marks = [self.last_mark] + [int(bool(m)) for m in eq["eq_erasure"]]
            self.last_y = ys[-1]
            self.last_r = rs[-1]
            self.last_mark = marks[-1]
            stage0 = (ys, rs, marks, en, gear, t)
        else:
            stage0 = ([0] * (self.lanes + 1), [0] * (self.lanes + 1), [0] * (self.lanes + 1), 0,
                      gear, t)
        self.ted_pipe = [stage0, stage1, stage2]

        # Step pipeline: logs from corr, then phi_meas; the reference four clocks behind the set
        if self.uv_q is not None:
            self.phi_q = phi(*self.uv_q)
        self.uv_q = (corr["in_phase"], corr["quadrature"])
        self.ref_hist = [phase_reference(zone, self.taps)] + self.ref_hist[:3]
        self.start_q = ctl.start

        self.correlator.step(adc_valid, adc_sample)
        self.ctl.advance(ctl)
        self.events = [e for e in self.events if e > t - 8]
        self.clock += 1


class Agc:
    """dsg_agc: gain step from the correlator and the gain loop on the slicer error."""

    def __init__(self, cfg):
        self.lanes = cfg["lanes"]
        self.ctl = LoopControl()
        self.gain_acc = 0
        self.saved = 0
        self.srv_gain_q = None
        self.mxmn_q = None
        self.m_q = None
        self.gstep_q = 0
        self.start_q = [0, 0]
        self.err_q = None
        self.esum_q = None
        self.events = []
        self.clock = 0

    def outputs(self):
        if self.srv_gain_q is not None:
            return {"fe_gain": self.srv_gain_q}
        return {"fe_gain": self.gain_acc >> PHASE_FRAC}

    def step(self, zone, set_load, ctl, ta_active, corr, eq, srv_hold=0, srv_gain=0, wait=0):
        t = self.clock
        self.srv_gain_q = srv_gain if srv_hold else None
        if set_load or ctl.restore:
            self.events.append(t)

        # Write: esum of eq clock t-2, step with stp two clocks after the start
        upd, dg = 0, 0
        if self.esum_q is not None:
            esum, en, gear, err_clock = self.esum_q
            live = not any(err_clock <= e <= t for e in self.events)
            if en and live:
                upd = 1
                k = zone["agc_trk"] if gear else zone["agc_acq"]
                dg = (esum << 8) >> k
        stp = self.start_q[1]
        new_acc = self.gain_acc - upd * dg + stp * self.gstep_q * (1 << PHASE_FRAC)
        new_acc = min(max(new_acc, 0), (1 << GAIN_ACC_W) - 1)

        if srv_hold and not set_load:
            pass
        elif set_load:
            self.gain_acc = zone["gain_init"] << PHASE_FRAC
            self.saved = self.gain_acc
        elif ctl.restore:
            self.gain_acc = self.saved
        else:
            if self.ctl.rise(ctl):
                self.saved = self.gain_acc
            self.gain_acc = new_acc

        # Error pipeline
        new_esum = None
        if self.err_q is not None:
            errs, en, gear, err_clock = self.err_q
            new_esum = (sum(errs), en, gear, err_clock)
        errs = []
        for level, err, mark in zip(eq["eq_level"], eq["eq_err"], eq["eq_erasure"]):
            errs.append(0 if mark else err if level > 0 else (-err if level < 0 else 0))
        en = loop_enable(ctl, self.ctl, eq["eq_valid"], ta_active, wait)
        self.en = en
        gear = int(self.ctl.gear_count >= zone["agc_gear"])
        self.err_q = (errs, en, gear, t)
        self.esum_q = new_esum

        # Step pipeline: mx and mn, M, gstep
        if self.m_q is not None:
            m = self.m_q
            self.gstep_q = 0 if m == 0 else (1025 - log_code(min(m, 65535)) + 2) >> 2
        if self.mxmn_q is not None:
            mx, mn = self.mxmn_q
            self.m_q = max(mx, mx - (mx >> 3) + (mn >> 1))
        a, b = abs(corr["in_phase"]), abs(corr["quadrature"])
        self.mxmn_q = (max(a, b), min(a, b))
        self.start_q = [ctl.start, self.start_q[0]]

        self.ctl.advance(ctl)
        self.events = [e for e in self.events if e > t - 8]
        self.clock += 1


def prbs7(count):
    out = []
    state = 0x7F
    for _ in range(count):
        bit = ((state >> 6) ^ (state >> 5)) & 1
        state = ((state << 1) | bit) & 0x7F
        out.append(bit)
    return out


PRBS = prbs7(127)


def mark_expectation(zone, glb, which):
    pattern = glb["sm1"] if which == 1 else glb["sm2"]
    if which == 1:
        tail = (0, 0)
    else:
        gap = zone["gap_len"]
        tail = (PRBS[(gap - 1) % 127], PRBS[(gap - 2) % 127])
    return list(mark_levels(glb["sm_len"], pattern, tail, zone["g0"], zone["g1"], zone["g2"]))


# Keep each mark's levels, which the sync search asks for in every clock
@functools.lru_cache(maxsize=None)
def mark_levels(n, pattern, tail, g0, g1, g2):
    b = [(pattern >> j) & 1 for j in range(n)] + list(tail)
    return tuple(eq_model.target_level(g0, g1, g2, (b[j + 2], b[j + 1], b[j])) for j in range(n))


@functools.lru_cache(maxsize=None)
def window_index(lanes, n):
    """History index of sample j of the window ending at each lane, lane 0 first."""
    return np.arange(lanes - 1, -1, -1)[:, None] + np.arange(n)


def sync_errors(history, marked, lanes, exps, margin):
    """Error counts of the windows ending at each lane of the newest clock in history, for
    each mark's expected levels in exps (of one length).

    A sample marked as an erasure is an error whatever its value.
    """
    index = window_index(lanes, len(exps[0]))
    samples = np.array(history, dtype=np.int64)[index]
    erased = np.array(marked, dtype=bool)[index]
    wrong = erased | (np.abs(samples - np.array(exps, dtype=np.int64)[:, None, :]) > margin)
    return wrong.sum(axis=2).tolist()


class ClockErrors:
    """sync_errors of one clock, counted when they are first looked at.

    The counts of most clocks are never used, because a window is chosen only while the
    sequencer searches and SM2's window only in its own decision clock.
    """

    def __init__(self, history, marked, lanes, exps, margin):
        self.inputs = (history, marked, lanes, exps, margin)
        self.counts = None

    def __getitem__(self, mark_index):
        if self.counts is None:
            self.counts = sync_errors(*self.inputs)
        return self.counts[mark_index]


def best_window(first, counts, last=None):
    """Position among first, first+1 and first+2 with the fewest errors, the earliest on a tie.

    Positions beyond last, the window's last position, take no part.
    """
    reach = 3 if last is None else min(3, last - first + 1)
    window = counts[first:first + reach]
    return first + window.index(min(window))


def sync_latency(cfg):
    """Sync latency A in bits: the sample pipeline and the equalizer's main cursor C - 1,
    less the gate synchronizer and the gate register."""
    cursor = (cfg["taps"] - 1) // 2
    return (PORT_TO_DFE + DFE_TO_EQ - GATE_SYNC - GATE_REGISTER) * cfg["lanes"] + cursor - 1


class Windows:
    """Gate positions of both sync windows of one sector, in samples counted from the gate."""

    def __init__(self, zone, glb, cfg, gate_clock):
        n = glb["sm_len"]
        w = zone["sync_window"]
        lanes = cfg["lanes"]
        self.lanes = lanes
        self.lane_log = lanes.bit_length() - 1
        self.latency = sync_latency(cfg)
        self.gate_clock = gate_clock
        self.q1 = zone["preamble_len"] + n - 1
        self.q2 = self.q1 + zone["gap_len"] + n
        self.span = {1: (self.q1 - w, self.q1 + w), 2: (max(self.q2 - w, self.q1 + w + 1),
                                                        self.q2 + w)}
        self.c1 = gate_clock + ((self.q1 + w + self.latency) >> self.lane_log)
        self.c2 = gate_clock + ((self.q2 + w + self.latency) >> self.lane_log)

    def position(self, clock, lane):
        """Gate position of lane of eq clock."""
        return (clock - self.gate_clock) * self.lanes + lane - self.latency

    def inside(self, which, clock, lane):
        low, high = self.span[which]
        return low <= self.position(clock, lane) <= high

    def clock_of(self, position):
        """Eq clock that holds a gate position."""
        return self.gate_clock + ((position + self.latency) >> self.lane_log)

    def last_offset(self, which, clock):
        """The window's last position, in samples from lane 0 of clock."""
        return self.span[which][1] - self.position(clock, 0)


class SyncSearch:
    """dsg_acq_sync: errors against the margin, counts, the best window and SM2's window.

    Registers as they stand in the current clock: the sample history, the
    counts of each mark three clocks back and their copy four clocks back, the
    hits four clocks back, the choice of the clock five back and SM2's
    window decision. Positions are in samples from lane 0 of the hit clock.
    """

    def __init__(self, lanes):
        self.lanes = lanes
        self.lane_log = lanes.bit_length() - 1
        self.history = [0] * (lanes + 32)
        self.marked = [0] * (lanes + 32)
        self.history_flag = 0
        self.errors = None
        self.counts = None
        self.copy = None
        self.hits = None
        self.choice = None
        self.window = None
        self.armed = None
        self.windows = None

    def arm(self, hit_clock, s1, zone, glb):
        """Open SM2's window after SM1 is taken at s1."""
        end = s1 + zone["gap_len"] + glb["sm_len"]
        last_clock = hit_clock + ((end + 2) >> self.lane_log)
        self.armed = {"m": hit_clock, "end": end, "c2": last_clock}

    def disarm(self):
        self.armed = None
        self.window = None

    def step(self, t, zone, glb, searched, eq_valid, eq_sample, eq_erasure=None):
        """End of clock t: every register takes its next value."""
        L = self.lanes
        exp = (mark_expectation(zone, glb, 1), mark_expectation(zone, glb, 2))
        margin = zone["sync_margin"]
        tol = zone["sync_tol"]

        # Best window of the hit clock t-4 inside its mark's window, from its hits, its
        # counts and the next clock's
        choice = None
        frame = self.windows
        if (self.hits is not None and self.hits[1] and self.copy is not None
                and self.counts is not None and frame is not None):
            hit_clock, _, hits = self.hits
            for which in (1, 2):
                inside = [o for o in range(L) if hits[which - 1][o]
                          and frame.inside(which, hit_clock, o)]
                if inside:
                    first = inside[0]
                    joined = self.copy[2][which - 1] + self.counts[2][which - 1]
                    last = frame.last_offset(which, hit_clock)
                    choice = {"m": hit_clock, "mark": which, "first": first,
                              "chosen": best_window(first, joined, last)}
                    break

        # SM2's window, decided in clock c2 + 3 from the counts of clocks c2 - 1 and c2
        window = self.window
        if self.armed is not None and t == self.armed["c2"] + 3:
            base = (self.armed["c2"] - 1 - self.armed["m"]) * L
            joined = self.copy[2][1] + self.counts[2][1]
            best = None
            for e in range(self.armed["end"] - 2, self.armed["end"] + 3):
                count = joined[e - base]
                if count <= tol and (best is None or count < best[1]):
                    best = (e, count)
            window = {"m": self.armed["m"], "found": best is not None,
                      "s2": None if best is None else best[0]}
            self.armed = None

        # Pipeline: hits and copy of the counts, counts, errors, history. Only the hits of a
        # searched clock are ever looked at, so the others are left out.
        hits = None
        if self.counts is not None:
            clock, flag, counts = self.counts
            hits = (clock, flag, [[int(c <= tol) for c in counts[k]] for k in range(2)]
                    if flag else None)
        copy = self.counts
        counts = self.errors
        errors = (t - 1, self.history_flag,
                  ClockErrors(self.history, self.marked, L, exp, margin))
        if eq_valid:
            self.history = list(reversed(eq_sample)) + self.history[:32]
            flags = [0] * L if eq_erasure is None else [int(bool(x)) for x in eq_erasure]
            self.marked = list(reversed(flags)) + self.marked[:32]
        self.history_flag = int(bool(searched and eq_valid))

        self.choice = choice
        self.window = window
        self.hits = hits
        self.copy = copy
        self.counts = counts
        self.errors = errors


def search_stream(zone, glb, cfg, stream, gate_clock, search_from=0, marks=None):
    """Search a stream of eq samples, one list of lanes a clock, from clock search_from on.

    gate_clock is the clock in which the sequencer takes the gate, which places both
    windows. marks, where given, holds the eq_erasure flags of each clock in the same form.

    Returns the mark taken (0, 1 or 2), the sample index of its chosen end, SM2's
    chosen end (in its window after SM1, or by the search) and the sample index of
    codeword bit 0, each None where it does not occur. Sample c L + l is lane l
    of clock c, and a mark is taken five clocks after the clock of its first hit.
    """
    lanes = cfg["lanes"]
    search = SyncSearch(lanes)
    search.windows = Windows(zone, glb, cfg, gate_clock)
    result = {"mark": 0, "position": None, "sm2": None, "start": None}
    taken = None
    idle = [[0] * lanes] * 8
    stream = list(stream)
    flags = [[0] * lanes] * len(stream) if marks is None else list(marks)
    for t, (samples, marked) in enumerate(zip(stream + idle, flags + idle)):
        if taken is None and search.choice is not None:
            taken = search.choice
            base = taken["m"] * lanes
            result.update(mark=taken["mark"], position=base + taken["chosen"])
            if taken["mark"] == 1:
                search.arm(taken["m"], taken["chosen"], zone, glb)
                result["start"] = result["position"] + zone["gap_len"] + glb["sm_len"] + 1
            else:
                result.update(sm2=result["position"], start=result["position"] + 1)
        if search.window is not None:
            if search.window["found"]:
                result.update(sm2=taken["m"] * lanes + search.window["s2"],
                              start=taken["m"] * lanes + search.window["s2"] + 1)
            search.window = None
        search.step(t, zone, glb, taken is None and t >= search_from, t < len(stream), samples,
                    marked)
    return result


class Acq:
    """dsg_acq: read-gate sequencer, lock, sync search, gap levels and capture."""

    def __init__(self, cfg, accept=lambda: True):
        self.cfg = cfg
        self.lanes = cfg["lanes"]
        self.lane_log = self.lanes.bit_length() - 1
        self.beats = (CODEWORD_BITS + POST_BITS) // self.lanes
        self.accept = accept
        self.state = IDLE
        self.gate_reg = 1
        self.write_gate_reg = 1
        self.gate_q = 1
        self.reason = None
        self.counter = 0
        self.start_clock = None
        self.windows = None
        self.clock = 0
        self.hold = 0
        self.outputs_reg = self._blank()
        self.lock_q = (0, 0)
        self.q_lock = 0
        self.ref_valid_next = [0] * self.lanes
        self.tone_hist = [0] * (32 // self.lanes // 2)
        self.preamble_ok = 0
        self.sync = SyncSearch(self.lanes)
        self.found = None
        self.sync_record = None
        self.eq_keep = []
        self.log = []

    def _blank(self):
        return {"open": 0, "first": 0, "beat": 0, "last": 0, "close": 0, "reason": 0,
                "sm2_framed": 0, "restore": 0, "start": 0,
                "cap_sample": [0] * self.lanes}

    def loop_ctl(self):
        s = self.state
        out = self.outputs_reg
        data_field = 0
        if s in (WAIT, DATA) and self.found is not None:
            data_field = int(self.clock >= self.found["d1"])
        tap_hold = int(s in (SETTLE, SEARCH) and self.windows is not None
                       and self.clock >= self.windows.c1 + DECISION_DELAY + 1)
        return eq_model.Ctl(
            gate=int(s in (TONE, SETTLE, SEARCH, WAIT, DATA)),
            start=out["start"],
            locked=int(s in (SEARCH, WAIT, DATA)),
            data_field=data_field,
            hold=self.hold,
            restore=out["restore"],
            tap_hold=tap_hold)

    def ref(self, zone, glb):
        """ref_valid and ref_level of this clock."""
        levels = preamble_levels(zone)
        ref_valid = list(self.ref_valid_next)
        ref_level = [levels[(l + self.q_lock) % 4] for l in range(self.lanes)]
        f = self.found
        if f is not None and f["mark"] == 1 and self.clock >= f["m"] + 7:
            n = glb["sm_len"]
            gap = zone["gap_len"]
            g = (zone["g0"], zone["g1"], zone["g2"])

            def bit(i):
                if i < gap:
                    return PRBS[i % 127]
                if i < gap + n:
                    return (glb["sm2"] >> (n - 1 - (i - gap))) & 1
                return 0

            for l in range(self.lanes):
                i = (self.clock - f["m"]) * self.lanes + l - f["s1"] - 1
                ref_valid[l] = int(i < gap + n)
                ref_level[l] = eq_model.target_level(*g, (bit(i - 2), bit(i - 1), bit(i)))
        return ref_valid, ref_level

    def idle(self):
        """The idle register: IDLE with the read gate register low."""
        return int(self.state == IDLE and not self.gate_reg)

    def step(self, zone, glb, read_gate, write_gate, zone_busy, set_valid, corr, eq, srv_hold=0,
             wait=0):
        """End of clock t. read_gate and write_gate are the synchronized gates, which the
        sequencer takes through its gate registers, so it acts on the gates of the clock
        before."""
        t = self.clock
        L = self.lanes
        gates_in = (read_gate, write_gate)
        read_gate, write_gate = self.gate_reg, self.write_gate_reg
        out = self._blank()
        levels = preamble_levels(zone)
        s = self.state
        nxt = s

        # Best window of the hit clock t-5, SM2's window, and whether SM2's window has closed
        choice = self.sync.choice
        window = self.sync.window
        closed = self.windows is not None and t >= self.windows.c2 + DECISION_DELAY

        # Tone held over this clock and the W/2 before it, with the window whole in this one
        tone_now = int(bool(corr["valid"] and corr["tone"]))
        held = int(tone_now and all(self.tone_hist) and corr["whole"])
        self.tone_hist = [tone_now] + self.tone_hist[:-1]

        # Sequencer
        if s == IDLE:
            if read_gate and not self.gate_q:
                if write_gate:
                    self.reason = END_ABORTED
                elif zone_busy or not set_valid:
                    self.reason = END_NO_ZONE
                elif srv_hold:
                    self.reason = END_SERVO
                else:
                    self.reason = None
                # open is seen in the OPEN clock and answered in the next one
                out["open"] = 1
                self.windows = Windows(zone, glb, self.cfg, t)
                nxt = OPEN
        elif s == OPEN:
            nxt = ANSWER
        elif s == ANSWER:
            if not self.accept():
                nxt = IDLE
            elif self.reason is not None:
                out["close"] = 1
                out["reason"] = self.reason
                nxt = IDLE
            else:
                nxt = TONE
                self.counter = 0
        elif s == TONE:
            limit = (zone["preamble_len"] >> self.lane_log) + 16
            if not read_gate or (not held and self.counter == limit):
                out["close"], out["reason"], out["restore"] = 1, END_NO_TONE, 1
                nxt = IDLE
            elif held:
                out["start"] = 1
                self.start_clock = t + 1
                nxt = SETTLE
            self.counter += 1
        elif s == SETTLE:
            hit, q = self.lock_q
            if not read_gate:
                out["close"], out["reason"], out["restore"] = 1, END_GATE_DROP, 1
                nxt = IDLE
            elif closed:
                out["close"], out["reason"], out["restore"] = 1, END_SYNC_TIMEOUT, 1
                nxt = IDLE
            elif hit:
                self.q_lock = q
                self.preamble_ok = 1
                nxt = SEARCH
            elif t - self.start_clock >= zone["lock_timeout"]:
                out["close"], out["reason"], out["restore"] = 1, END_SYNC_TIMEOUT, 1
                nxt = IDLE
        elif s == SEARCH:
            if not read_gate:
                out["close"], out["reason"], out["restore"] = 1, END_GATE_DROP, 1
                nxt = IDLE
            elif choice is not None:
                m, which, chosen = choice["m"], choice["mark"], choice["chosen"]
                r = chosen + 1 + (zone["gap_len"] + glb["sm_len"] if which == 1 else 0)
                self.found = {"mark": which, "m": m, "first": choice["first"],
                              "s1": chosen if which == 1 else None, "r": r,
                              "d1": m + (r >> self.lane_log)}
                # Sample indices count L a clock from clock 0 of this model
                self.sync_record = {"mark": which, "found_clock": t,
                                    "first": m * L + choice["first"], "sm1": None, "sm2": None,
                                    "start": m * L + r}
                if which == 1:
                    self.sync.arm(m, chosen, zone, glb)
                    self.sync_record["sm1"] = m * L + chosen
                else:
                    self.sync_record["sm2"] = m * L + chosen
                nxt = WAIT
            elif closed:
                out["close"], out["reason"], out["restore"] = 1, END_SYNC_TIMEOUT, 1
                nxt = IDLE
        elif s in (WAIT, DATA):
            f = self.found
            if s == WAIT and window is not None:
                # SM2 found in its window places the data field
                if window["found"]:
                    f["r"] = window["s2"] + 1
                    self.sync_record["sm2"] = f["m"] * L + window["s2"]
                    self.sync_record["start"] = f["m"] * L + f["r"]
            d = f["m"] + (f["r"] >> self.lane_log)
            k = t + 1 - (d + 7)
            if not read_gate:
                out["close"], out["reason"] = 1, END_GATE_DROP
                nxt = IDLE
            elif 0 <= k < self.beats:
                out["beat"] = 1
                out["first"] = int(k == 0)
                out["last"] = int(k == self.beats - 1)
                out["sm2_framed"] = int(k == 0 and f["mark"] == 2)
                out["cap_sample"] = self._beat(t - 6, f["r"] % L)
                if k == 0:
                    nxt = DATA
                if k == self.beats - 1:
                    nxt = IDLE

        # Lock check on eq clock t
        hit, q_lock = 0, 0
        if s == SETTLE and self.start_clock is not None and t - self.start_clock >= EN_DELAY + wait:
            err_ok = all(abs(e) <= zone["eq_err_thresh"] for e in eq["eq_err"])
            matches = [all(eq["eq_level"][l] == levels[(l + q) % 4] for l in range(L))
                       for q in range(4)]
            if eq["eq_valid"] and err_ok and any(matches):
                hit, q_lock = 1, matches.index(True)
        self.lock_q = (hit, q_lock)

        # Preamble levels after lock
        # Preamble levels while every SEARCH clock so far matched in L-1 lanes
        self.ref_valid_next = [0] * L
        if s == SEARCH:
            matched = sum(int(eq["eq_level"][l] == levels[(l + self.q_lock) % 4])
                          for l in range(L))
            if matched < L - 1:
                self.preamble_ok = 0
            if self.preamble_ok and nxt == SEARCH:
                self.ref_valid_next = [1] * L

        # Sync search on eq clock t; SM2's window lives only while the sector waits for it
        if nxt == IDLE or s == IDLE:
            self.sync.disarm()
        self.sync.window = None
        self.sync.step(t, zone, glb, s == SEARCH, eq["eq_valid"], eq["eq_sample"],
                       eq["eq_erasure"])

        # Keep six clocks of eq outputs for the beats
        self.eq_keep.append((t, list(eq["eq_sample"]), list(eq["eq_erasure"])))
        self.eq_keep = self.eq_keep[-7:]

        if nxt == IDLE and s != IDLE:
            self.log.append({"clock": t, "from": STATE_NAMES[s], "reason": out["reason"],
                             "close": out["close"], "found": self.found})
        if s == IDLE and nxt == OPEN:
            self.found = None
            self.start_clock = None
            self.sync.windows = self.windows
        self.state = nxt
        self.gate_q = read_gate
        self.gate_reg, self.write_gate_reg = (int(bool(g)) for g in gates_in)
        self.hold = glb["loop_freeze"]
        self.outputs_reg = out
        self.clock += 1

    def _beat(self, first_clock, a):
        """Beat of eq clocks first_clock (lanes a..L-1) and first_clock+1 (lanes 0..a-1)."""
        L = self.lanes
        keep = {c: (smp, era) for c, smp, era in self.eq_keep}
        if a == 0:
            smp, era = keep[first_clock]
            return [(e << 7) | (s & 0x7F) for s, e in zip(smp, era)]
        smp0, era0 = keep[first_clock]
        smp1, era1 = keep[first_clock + 1]
        lanes = [(era0[l] << 7) | (smp0[l] & 0x7F) for l in range(a, L)]
        lanes += [(era1[l] << 7) | (smp1[l] & 0x7F) for l in range(a)]
        return lanes
