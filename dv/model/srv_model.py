"""Bit-exact model of the servo demodulator dsg_srv."""

import importlib.util
import pathlib

import numpy as np

if __package__:
    from .srv_defaults import SAM_DEFAULTS
else:
    from srv_defaults import SAM_DEFAULTS

ROOT = pathlib.Path(__file__).resolve().parents[2]


def load_table_generator():
    spec = importlib.util.spec_from_file_location("dsg_srv_table_gen",
                                                  ROOT / "rtl" / "dsg_srv_table_gen.py")
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    return module


TABLES = load_table_generator()
QUARTER = np.array(TABLES.quarter_table(), dtype=np.int64)
ATAN = list(TABLES.atan_table())
DEFAULT_TEMPLATE = list(TABLES.default_template())

FRAC_W = 16
POS_W = 28
POS_MASK = (1 << POS_W) - 1
Z_W = 20
Z_MASK = (1 << Z_W) - 1
MAG_W = 27
MAG_MASK = (1 << MAG_W) - 1
SUM_W = 26
SYM_SUM_W = 21
CORDIC_W = 28
DELAY = 26
CORDIC_LAT = 18
DROP_LAT = 22

# Clocks from a wedge clock to the events it causes, relative to c0 + j
DELAYED = DELAY + 1
SAM_DECIDED = DELAYED + 9
BURST_DONE = DELAYED + 1 + 4 + CORDIC_LAT
DROP_DONE = DELAYED + DROP_LAT
BURST_START = 9

# Status codes and valid bits
SRV_OK, SRV_REFUSED, SRV_SAM_MISSED, SRV_GATE_DROP = 0, 1, 2, 3
VALID_AMP, VALID_SAM, VALID_TRACK, VALID_WEDGE = 1, 2, 4, 8
VALID_BURST = (16, 32, 64, 128)

# Reset values of the format registers
DEFAULT_FMT = {
    "pre_len": 64, "settle": 12, "dft_len": 16, "sam": SAM_DEFAULTS["sam"],
    "sam_len": SAM_DEFAULTS["sam_len"], "sam_window": SAM_DEFAULTS["sam_window"],
    "sam_tol": SAM_DEFAULTS["sam_tol"], "weak": SAM_DEFAULTS["weak"], "track_bits": 16,
    "wedge_bits": 8, "burst_len": 32, "burst_gap": 4, "burst_edge": 2, "phase_ofs": 0,
    "gain": 128, "template": DEFAULT_TEMPLATE,
}

# Widths of dsg_srv_result_t, most significant field first
RESULT_FIELDS = (("status", 3), ("valid", 8), ("sam_pos", 12), ("track", 24), ("wedge", 12),
                 ("burst3", 27), ("burst2", 27), ("burst1", 27), ("burst0", 27), ("amp", 27))
RESULT_W = sum(width for _, width in RESULT_FIELDS)


def sinv(phi):
    """Quarter-wave sine of phase indices 0 to 255, as the table gives it."""
    phi = np.asarray(phi, dtype=np.int64)
    quadrant = phi >> 6
    index = phi & 63
    value = np.where(quadrant & 1, QUARTER[63 - index], QUARTER[index])
    return np.where(quadrant >= 2, -value, value)


def cosv(phi):
    return sinv((np.asarray(phi, dtype=np.int64) + 64) & 255)


def cordic(i_sum, q_sum):
    """Vectoring CORDIC: (mag, angle) of one (I, Q) pair."""
    if i_sum >= 0:
        x, y, z = i_sum, q_sum, 0
    elif q_sum >= 0:
        x, y, z = q_sum, -i_sum, 1 << 18
    else:
        x, y, z = -q_sum, i_sum, (-(1 << 18)) & Z_MASK
    for i in range(len(ATAN)):
        d = 1 if y >= 0 else -1
        x, y = x + d * (y >> i), y - d * (x >> i)
        z = (z + d * ATAN[i]) & Z_MASK
        assert 0 <= x < (1 << (CORDIC_W - 1)) and abs(y) < (1 << (CORDIC_W - 1)), "CORDIC range"
    return x & MAG_MASK, ((z + 8) & Z_MASK) >> 4


def empty_result(status):
    return {"status": status, "valid": 0, "sam_pos": 0, "track": 0, "wedge": 0,
            "burst": [0, 0, 0, 0], "amp": 0}


def pack_result(res):
    """dsg_srv_result_t as one integer, status in the top bits."""
    values = {"status": res["status"], "valid": res["valid"], "sam_pos": res["sam_pos"],
              "track": res["track"], "wedge": res["wedge"], "amp": res["amp"]}
    for k in range(4):
        values[f"burst{k}"] = res["burst"][k]
    word = 0
    for name, width in RESULT_FIELDS:
        word = (word << width) | (values[name] & ((1 << width) - 1))
    return word


def gray_decode(symbols):
    value = 0
    bit = 0
    for g in symbols:
        bit ^= int(g)
        value = (value << 1) | bit
    return value


def binary_value(symbols):
    value = 0
    for g in symbols:
        value = (value << 1) | int(g)
    return value


def window_sums(x, n, phi, clocks, lanes, first, end, start_clock):
    """One DFT window from start_clock: (open, close, I, Q) or None when it does not close.

    n and phi are the servo bits and phase indices of every sample, and clocks the number
    of wedge clocks whose gate bit is high and that the window may use.
    """
    inside = (n >= first) & (n < end)
    lane0 = n[::lanes]
    span = inside[start_clock * lanes:clocks * lanes].reshape(-1, lanes).any(axis=1)
    opened = np.flatnonzero(span)
    if opened.size == 0:
        return None
    open_clock = start_clock + int(opened[0])
    past = np.flatnonzero(lane0[open_clock + 1:clocks] >= end)
    if past.size == 0:
        return None
    close_clock = open_clock + 1 + int(past[0])
    take = np.zeros(n.size, dtype=bool)
    take[open_clock * lanes:close_clock * lanes] = inside[open_clock * lanes:close_clock * lanes]
    i_sum = int(np.sum(x[take] * cosv(phi[take])))
    q_sum = int(np.sum(x[take] * sinv(phi[take])))
    limit = 1 << (SUM_W - 1)
    assert -limit <= i_sum < limit and -limit <= q_sum < limit, "DFT sum range"
    return open_clock, close_clock, i_sum, q_sum


class Wedge:
    """Everything one taken wedge computes, from the samples and gate bits of its clocks.

    samples holds the lanes of wedge clocks 0, 1, ... (wedge clock j is clock c0 + j) and
    gate the synchronized gate of the same clocks. Clock fields are wedge clocks.
    """

    def __init__(self, fmt, step, lanes, samples, gate):
        self.fmt = fmt
        self.step = step
        self.lanes = lanes
        samples = np.asarray(samples, dtype=np.int64).reshape(-1, lanes)
        gate = np.asarray(gate, dtype=np.int64)

        # Keep to the clocks before the positions wrap
        limit = POS_MASK // (lanes * step)
        count = min(len(gate), samples.shape[0], limit)
        self.clocks = count
        gate = gate[:count]
        low = np.flatnonzero(gate == 0)
        self.fall = int(low[0]) if low.size else None
        self.live = self.fall if self.fall is not None else count
        x = samples[:count].reshape(-1)
        k = np.arange(count * lanes, dtype=np.int64)
        pos = (k * step) & POS_MASK
        self.pos = pos

        self.pre = None
        self.beta = None
        self.sam = None
        self.missed = None
        self.track = None
        self.wedge = None
        self.bursts = []
        self.decisions = None
        self.threshold = None
        self.events = set()
        self.run(x, pos)
        self.result_clock, self.result = self.finish()

    def run(self, x, pos):
        fmt, lanes = self.fmt, self.lanes

        # Preamble window on the undelayed positions
        first = fmt["settle"]
        end = first + fmt["dft_len"]
        window = window_sums(x, pos >> FRAC_W, (pos >> 10) & 255, self.live, lanes, first, end, 0)
        if window is None:
            return
        _, close, i_sum, q_sum = window
        mag, angle = cordic(i_sum, q_sum)
        self.pre = {"close": close, "i": i_sum, "q": q_sum, "mag": mag, "angle": angle}
        # Place the tone's group start within half a period, so a gate e servo bits off
        # moves the SAM by the whole tone periods nearest to e
        turn = (angle - fmt["phase_ofs"] + (1 << 15)) % (1 << 16) - (1 << 15)
        self.beta = turn * 4

        # Symbol path from the wedge clock before the close
        start = close - 1
        qpos = (pos - self.beta) & POS_MASK
        self.qpos = qpos
        self.align = fmt["pre_len"] % 2
        self.threshold = (mag * fmt["weak"]) >> FRAC_W
        tpl = np.array(fmt["template"], dtype=np.int64)
        seg = slice(start * lanes, self.live * lanes)
        r = (qpos[seg] - self.align * (1 << FRAC_W)) & POS_MASK
        sym = r >> 17
        prod = x[seg] * tpl[(r >> 12) & 31]
        first_sym = int(sym[0])
        if np.any((r[::lanes] & 0x1FFFF) == 0):
            self.events.add("lane 0 on a symbol boundary")
        keep = sym > first_sym
        sums = np.bincount(sym[keep] - first_sym - 1, weights=prod[keep]).astype(np.int64)
        limit = 1 << (SYM_SUM_W - 1)
        assert np.all(sums >= -limit) and np.all(sums < limit), "symbol sum range"
        if np.any(sums == 0):
            self.events.add("symbol sum of zero")

        # A symbol is complete in the clock of the first sample past it
        upto = np.searchsorted(sym, np.arange(first_sym + 2, first_sym + 2 + sums.size),
                               side="left")
        complete = upto < sym.size
        done_clock = start + upto[complete] // lanes
        decided = int(np.count_nonzero(complete))
        sums = sums[:decided]
        self.decisions = {"first": first_sym, "sums": sums,
                          "bits": (sums > 0).astype(np.int64),
                          "weak": (np.abs(sums) < self.threshold).astype(np.int64),
                          "clock": done_clock}
        self.search()
        if self.sam is None:
            return
        self.fields()
        self.measure_bursts(x)

    def candidates(self):
        """(clock, k, m, b, errors, weak) of every candidate the search counts, in time order."""
        fmt, dec = self.fmt, self.decisions
        length = fmt["sam_len"]
        pattern = np.array([(fmt["sam"] >> (length - 1 - i)) & 1 for i in range(length)])
        reach = (fmt["sam_window"] + 2) // 4
        out = []
        for k in range(-reach, reach + 1):
            b = fmt["pre_len"] + 4 * k
            index = (b - self.align) // 2 - dec["first"] - 1
            if index < 0 or index + length > dec["bits"].size:
                continue
            bits = dec["bits"][index:index + length]
            weak = dec["weak"][index:index + length]
            errors = int(np.count_nonzero((bits != pattern) | (weak == 1)))
            m = dec["first"] + 1 + index + length - 1
            out.append((int(dec["clock"][index + length - 1]), k, m, b, errors,
                        int(np.count_nonzero(weak))))

        # With the last place never evaluated, the first evaluated candidate past it ends
        # the search; it lies at no place and cannot hit
        last = (fmt["pre_len"] + 4 * reach - self.align) // 2 - dec["first"] - 1
        if last < 0 and length <= dec["bits"].size:
            out.append((int(dec["clock"][length - 1]), reach + 1, dec["first"] + length,
                        2 * (dec["first"] + 1) + self.align, length + 1, 0))
        return sorted(out)

    def search(self):
        tol = self.fmt["sam_tol"]
        reach = (self.fmt["sam_window"] + 2) // 4
        for clock, k, m, b, errors, weak in self.candidates():
            if errors <= tol:
                self.events.add(f"SAM found at place {k:+d} of {reach:+d}")
                if weak:
                    self.events.add("SAM found with a weak symbol")
                self.sam = {"clock": clock, "k": k, "m": m, "b": b, "errors": errors}
                return
            if weak and errors - weak <= tol:
                self.events.add("candidate refused for its weak symbols")
            if k >= reach:
                self.events.add("SAM missed")
                self.missed = clock
                return

    def symbol_field(self, first_m, count):
        """Decisions and completion clock of count symbols from first_m at the SAM's alignment."""
        dec = self.decisions
        offset = first_m - dec["first"] - 1
        if count == 0:
            return [], None
        if offset + count > dec["bits"].size:
            return None, None
        return (list(dec["bits"][offset:offset + count]),
                int(dec["clock"][offset + count - 1]))

    def fields(self):
        fmt = self.fmt
        m = self.sam["m"]
        bits, clock = self.symbol_field(m + 1, fmt["track_bits"])
        if bits is None:
            return
        self.track = {"value": gray_decode(bits), "clock": clock}
        bits, clock = self.symbol_field(m + 1 + fmt["track_bits"], fmt["wedge_bits"])
        if bits is None:
            return
        if clock is None:
            clock = self.track["clock"]
        self.wedge = {"value": binary_value(bits), "clock": clock}

    def measure_bursts(self, x):
        fmt, lanes = self.fmt, self.lanes
        start = (self.sam["b"] + 2 * fmt["sam_len"] + 2 * fmt["track_bits"]
                 + 2 * fmt["wedge_bits"] + fmt["burst_gap"])
        n = self.qpos >> FRAC_W
        phi = (self.qpos >> 10) & 255
        clock = self.sam["clock"] + BURST_START
        self.burst_starts = []
        for k in range(4):
            first = start + fmt["burst_edge"]
            end = start + fmt["burst_len"] - fmt["burst_edge"]
            self.burst_starts.append(start)
            if clock >= self.live:
                return
            window = window_sums(x, n, phi, self.live, lanes, first, end, clock)
            if window is None:
                return
            open_clock, close, i_sum, q_sum = window
            mag, _ = cordic(i_sum, q_sum)
            if k < 3:
                follow = start + fmt["burst_len"] + fmt["burst_gap"] + fmt["burst_edge"]
                if n[close * lanes + lanes - 1] >= follow:
                    self.events.add("next burst window begins in a close clock")
            self.bursts.append({"open": open_clock, "close": close, "i": i_sum, "q": q_sum,
                                "mag": mag, "first": first, "end": end})
            clock = close + 1
            start += fmt["burst_len"] + fmt["burst_gap"]

    def finish(self):
        """Clock (relative to c0) at whose end the result is written, and the result."""
        events = []
        if len(self.bursts) == 4:
            res = empty_result(SRV_OK)
            res["valid"] = 0xFF
            self.fill(res)
            events.append((self.bursts[3]["close"] + BURST_DONE, res))
        if self.missed is not None:
            res = empty_result(SRV_SAM_MISSED)
            res["valid"] = VALID_AMP
            res["amp"] = self.pre["mag"]
            events.append((self.missed + SAM_DECIDED, res))
        if self.fall is not None and len(self.bursts) < 4:
            res = empty_result(SRV_GATE_DROP)
            self.fill(res)
            events.append((self.fall + DROP_DONE, res))
        if not events:
            return None, None
        return min(events, key=lambda event: event[0])

    def fill(self, res):
        valid = 0
        if self.pre is not None:
            valid |= VALID_AMP
            res["amp"] = self.pre["mag"]
        if self.sam is not None and self.missed is None:
            valid |= VALID_SAM
            res["sam_pos"] = self.sam["b"] & 0xFFF
        if self.track is not None:
            valid |= VALID_TRACK
            res["track"] = self.track["value"] & 0xFFFFFF
        if self.wedge is not None:
            valid |= VALID_WEDGE
            res["wedge"] = self.wedge["value"] & 0xFFF
        for k, burst in enumerate(self.bursts):
            valid |= VALID_BURST[k]
            res["burst"][k] = burst["mag"]
        res["valid"] = valid


IDLE, RUN, DONE = 0, 1, 2


class Unit:
    """dsg_srv clock by clock.

    step() takes the inputs of clock t (the values sampled at edge t + 1) and returns the
    outputs of clock t. The unit registers the synchronized gate (gate_reg) and the samples
    once more, so wedge clock j carries dfe_sample and srv_gate of clock c0 - 1 + j. The
    inputs may carry host_in_reset (0 when absent). A taken
    wedge is computed whole in its rise clock c0 from the samples and gate bits to come,
    which the caller passes as future(c0 - 1) -> (samples, gate).
    """

    def __init__(self, lanes):
        self.lanes = lanes
        self.clear()
        self.results = []
        self.wedges = []

    def clear(self):
        self.state = IDLE
        self.gate_reg = 1
        self.gate_q = 1
        self.hold = 0
        self.idle = 0
        self.send = 0
        self.pending = False
        self.result = empty_result(0)
        self.wedge = None
        self.c0 = None

    def make_wedge(self, t, inputs, future):
        samples, gates = future(t - 1)
        return Wedge(inputs["fmt"], inputs["step"], self.lanes, samples, gates)

    def step(self, t, inputs, future):
        if not inputs["rst_n"]:
            self.clear()
            return {"hold": 0, "idle": 0, "send": 0, "result": None}
        out = {"hold": self.hold, "idle": self.idle, "send": self.send,
               "result": dict(self.result) if self.send else None}

        gate = self.gate_reg
        taken = False
        write = None
        state_next = self.state
        if self.state == IDLE:
            if gate and not self.gate_q and inputs["set_valid"]:
                if inputs["acq_idle"] and inputs["wr_idle"]:
                    taken = True
                    state_next = RUN
                    self.c0 = t
                    self.wedge = self.make_wedge(t, inputs, future)
                    self.wedges.append((t, self.wedge))
                else:
                    write = empty_result(SRV_REFUSED)
                    state_next = DONE
        elif self.state == RUN:
            if self.wedge.result_clock is not None and t == self.c0 + self.wedge.result_clock:
                write = self.wedge.result
                state_next = DONE

        # Hand-over and return to idle
        pending_next = (self.pending and not self.send) or write is not None
        if self.state == DONE and not pending_next and not gate:
            state_next = IDLE
        if write is not None:
            self.result = write
            self.results.append((t, write))
        self.send = int(pending_next and not inputs["res_busy"])
        self.pending = pending_next
        self.hold = int(bool(gate) and (taken or bool(self.hold)))
        # The host reset state holds both gate registers at 1
        host = bool(inputs.get("host_in_reset", 0))
        gate_next = int(bool(inputs["gate"]) or host)
        self.idle = int(state_next == IDLE and not gate_next)
        self.gate_q = 1 if host else gate
        self.gate_reg = gate_next
        self.state = state_next
        return out


class GateSync:
    """The servo bit of dsg_gate_sync: two flops that leave a reset at 1."""

    def __init__(self):
        self.stages = [1, 1]

    def step(self, rst_n, gate):
        """Synchronized gate q of this clock; takes the port gate of the same clock."""
        if not rst_n:
            self.stages = [1, 1]
            return 1
        q = self.stages[1]
        self.stages = [int(bool(gate)), self.stages[0]]
        return q
