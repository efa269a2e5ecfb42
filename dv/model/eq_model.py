"""Bit-exact per-clock model of dsg_dfe and dsg_eq."""

import functools
import operator
from dataclasses import dataclass

LARGE = {"lanes": 8, "taps": 10, "lms": "full", "readers": 2}
SMALL = {"lanes": 4, "taps": 8, "lms": "sign_sign", "readers": 1}

ACC_W = 24
ACC_FRAC = 14
OFFSET_W = 24
GEAR_MAX = 65535
TONE_PERIOD = 8
TONE_FRAC = 64
# Clocks from the last decision of a window to the tone flag it sets
TONE_LATENCY = 5
# Values of the tone guard's thresholds that a zone dict without them gets
TONE_DEFAULTS = {"tone_miss": 20, "tone_hyst": 12}
RUNAWAY_WINDOW = 64
TAP_LATENCY = 4
OFFSET_LATENCY = 3
RUNAWAY_LATENCY = 2
TA_WINDOW = 4
TA_HOLD_UNIT = 64
POLE_STEP_MAX = 1023
ADC_MIN = -32
ADC_MAX = 31

SET_FIELDS = ("g0", "g1", "g2", "eq_mu_acq", "eq_mu_trk", "eq_leak", "eq_gear",
              "eq_err_thresh", "eq_err_limit", "tone_window", "tone_miss", "tone_hyst",
              "eq_freeze")

CTL_FIELDS = ("gate", "start", "locked", "data_field", "hold", "restore", "tap_hold")


def zone_field(zone, name):
    """A zone field, with the default of a tone threshold that the dict does not hold."""
    if name in TONE_DEFAULTS:
        return zone.get(name, TONE_DEFAULTS[name])
    return zone[name]


def sat(value, width):
    high = (1 << (width - 1)) - 1
    if value > high:
        return high
    if value < -high - 1:
        return -high - 1
    return value


def sgn(value):
    return (value > 0) - (value < 0)


@functools.lru_cache(maxsize=None)
def slicer_levels(g0, g1, g2):
    """Non-negative levels S4..S7 and the thresholds t45, t56, t67."""
    p, q, r = sorted((abs(g0), abs(g1), abs(g2)), reverse=True)
    s7 = p + q + r
    s6 = p + q - r
    s5 = p - q + r
    s4 = abs(p - q - r)
    return (s4, s5, s6, s7), (s4 + s5, s5 + s6, s6 + s7)


def slice_level(e, g0, g1, g2):
    (s4, s5, s6, s7), (t45, t56, t67) = slicer_levels(g0, g1, g2)
    if e >= 0:
        if 2 * e > t67:
            return s7
        if 2 * e > t56:
            return s6
        if 2 * e > t45:
            return s5
        return s4
    if 2 * e < -t67:
        return -s7
    if 2 * e < -t56:
        return -s6
    if 2 * e < -t45:
        return -s5
    return -s4


def target_level(g0, g1, g2, bits):
    """Level of three NRZ bits, as dsg_pkg computes it (7 bits).

    bits is indexed as the SystemVerilog vector: bits[2] is the newest, so the
    tuple is written oldest first.
    """
    total = ((g0 if bits[2] else -g0) + (g1 if bits[1] else -g1)
             + (g2 if bits[0] else -g2))
    total &= 0x7F
    return total - 128 if total & 0x40 else total


@dataclass
class Ctl:
    gate: int = 0
    start: int = 0
    locked: int = 0
    data_field: int = 0
    hold: int = 0
    restore: int = 0
    tap_hold: int = 0


class LoopControl:
    """gate_q, started and gear_count, the copies each unit keeps."""

    def __init__(self):
        self.gate_q = 0
        self.started = 0
        self.gear_count = 0

    def rise(self, ctl):
        return ctl.gate and not self.gate_q

    def fall(self, ctl):
        return (not ctl.gate) and self.gate_q

    def advance(self, ctl):
        self.started = int(bool(ctl.gate and (self.started or ctl.start)))
        self.gear_count = 1 if ctl.start else min(self.gear_count + 1, GEAR_MAX)
        self.gate_q = int(bool(ctl.gate))


class Dfe:
    """dsg_dfe: port register, asymmetry and offset correction, offset loop."""

    def __init__(self, cfg):
        self.lanes = cfg["lanes"]
        self.ctl = LoopControl()
        self.port_x = [0] * self.lanes
        self.port_v = 0
        self.out_sample = [0] * self.lanes
        self.out_valid = 0
        self.offset_acc = 0
        self.offset_saved = 0
        self.offset_q = 0
        self.asym_q = 0
        self.pole = 0
        self.out_erasure = [0] * self.lanes
        # Asperity detector: (clock sum, clip count) of the three port registers before this
        # one, then A, E, the quiet count q and the re-trip count r
        self.ta_sums = [(0, 0)] * (TA_WINDOW - 1)
        self.ta_state = 0
        self.ta_erase = 0
        self.ta_quiet = 0
        self.ta_retrip = 0
        # Pole steps: count n, step flag F and return flag B
        self.pole_count = 0
        self.pole_flag = 0
        self.pole_return = 0
        # Error pipeline: (registered errors, en, shift, error clock)
        self.err_q = None
        self.group_q = None
        self.step_q = None
        self.events = []
        self.clock = 0

    def hold_clocks(self, zone):
        return zone.get("ta_hold", 0) * TA_HOLD_UNIT // self.lanes

    def ta_update(self, zone, run, window):
        """Next A, E and q from the window of this clock."""
        window_sum, window_clips = window
        scale = TA_WINDOW * self.lanes
        release = zone.get("ta_release", 0) or zone["ta_level"]
        detect = run and (
            abs(window_sum) > zone["ta_level"] * scale
            or (zone["ta_clip_count"] != 0 and window_clips >= zone["ta_clip_count"]))
        quiet = not detect and abs(window_sum) <= release * scale
        if not run:
            return 0, 0, 0
        if detect:
            return 1, 1, 0
        if self.ta_state and not quiet:
            return 1, self.ta_erase, 0
        if self.ta_state and self.ta_quiet < self.hold_clocks(zone):
            return 1, 0, self.ta_quiet + 1
        return 0, 0, 0

    def pole_update(self, zone, run, active_next):
        """Next fe_pole, n, r, F and B."""
        pole, count = self.pole, self.pole_count
        normal = zone["pole_code"]
        hold = self.hold_clocks(zone)

        def step(interval):
            if count + 1 >= interval:
                return pole + (normal > pole) - (normal < pole), 0
            return pole, min(count + 1, POLE_STEP_MAX)

        if active_next:
            flag = int(bool(self.pole_flag or (not self.ta_state and self.ta_retrip > 0)))
            return zone["pole_ta"], POLE_STEP_MAX, 0, flag, 0
        if (not run and (self.ta_state or self.pole_flag or self.pole_return)
                and pole != normal):
            return (*step(1 << (2 + zone.get("ta_gap_step", 0))), 0, 0, 1)
        if not run:
            return normal, 0, 0, 0, 0
        if self.ta_state and not self.pole_flag:
            return normal, 0, zone.get("ta_retrip", 0) * hold, 0, 0
        if self.pole_flag and pole != normal:
            return (*step(hold), 0, 1, 0)
        return normal, 0, max(self.ta_retrip - 1, 0), self.pole_flag, 0

    def outputs(self):
        return {"dfe_valid": self.out_valid, "dfe_sample": list(self.out_sample),
                "dfe_erasure": list(self.out_erasure), "fe_pole": self.pole,
                "ta_active": self.ta_state, "ta_erase": self.ta_erase}

    def step(self, zone, set_load, ctl, adc_valid, adc_sample, eq_valid, eq_err, glb=None,
             eq_erasure=None, srv_hold=0):
        """Advance one clock with the inputs of this clock."""
        t = self.clock
        ta_enable = int(bool(glb and glb.get("ta_enable", 0)))
        if set_load or ctl.restore:
            self.events.append(t)

        # Asperity window over the port registers of clocks t-3 to t, and the state it sets
        clock_sum = sum(self.port_x) if self.port_v else 0
        clips = sum(int(x in (ADC_MIN, ADC_MAX)) for x in self.port_x) if self.port_v else 0
        sums = self.ta_sums + [(clock_sum, clips)]
        self.ta_sums = sums[1:]
        window = (sum(v[0] for v in sums), sum(v[1] for v in sums))
        run = bool(ta_enable and ctl.gate)
        active_next, erase_next, quiet_next = self.ta_update(zone, run, window)
        pole_next = self.pole_update(zone, run, active_next)

        # Hold the asperity state and the pole through a servo wedge
        if srv_hold:
            active_next, erase_next, quiet_next = self.ta_state, self.ta_erase, self.ta_quiet
            pole_next = (self.pole, self.pole_count, self.ta_retrip, self.pole_flag,
                         self.pole_return)

        # Clipped samples leave marked with the sample
        new_erasure = [int(bool(ta_enable and self.port_v and x in (ADC_MIN, ADC_MAX)))
                       for x in self.port_x]

        # Correct the port-registered samples with the coefficient of the clock before
        a = self.asym_q
        self.asym_q = zone["asym_a"]
        new_out = []
        for x in self.port_x:
            corrected = 32 * x - ((a * x * x) >> 7) - self.offset_q
            new_out.append(sat(corrected >> 4, 8))
        new_valid = self.port_v

        # Offset register from the accumulator
        new_offset_q = (self.offset_acc >> 12) - 8

        # Accumulator update from the step of the error in clock t-3
        acc = self.offset_acc
        if self.step_q is not None:
            step, en, err_clock = self.step_q
            live = not any(err_clock <= e <= t for e in self.events)
            if en and live:
                acc = sat(acc + step, OFFSET_W)
        if srv_hold and not set_load:
            pass
        elif set_load:
            self.offset_acc = 0
            self.offset_saved = 0
        elif ctl.restore:
            self.offset_acc = self.offset_saved
        else:
            if self.ctl.rise(ctl):
                self.offset_saved = self.offset_acc
            self.offset_acc = acc

        # Error pipeline
        lanes_log = self.lanes.bit_length() - 1
        new_step = None
        if self.group_q is not None:
            total, en, shift, err_clock = self.group_q
            new_step = (((total << 16) >> (shift + lanes_log)), en, err_clock)
        new_group = None
        if self.err_q is not None:
            errs, en, shift, err_clock = self.err_q
            new_group = (sum(errs), en, shift, err_clock)
        en = int(bool(eq_valid and ctl.gate and self.ctl.started and not ctl.hold))
        shift = zone["dfe_trk"] if self.ctl.gear_count >= zone["eq_gear"] else zone["dfe_acq"]
        marks = eq_erasure if eq_erasure is not None else [0] * self.lanes
        errs = [0 if mark else err for err, mark in zip(eq_err, marks)]
        self.err_q = (errs, en, shift, t)
        self.group_q = new_group
        self.step_q = new_step

        self.out_sample = new_out
        self.out_valid = new_valid
        self.offset_q = new_offset_q
        self.port_x = list(adc_sample)
        self.port_v = adc_valid
        self.out_erasure = new_erasure
        self.ta_state, self.ta_erase, self.ta_quiet = active_next, erase_next, quiet_next
        (self.pole, self.pole_count, self.ta_retrip, self.pole_flag,
         self.pole_return) = pole_next
        self.ctl.advance(ctl)
        self.events = [e for e in self.events if e > t - 8]
        self.clock += 1


def two_reader_zone(cfg, zone):
    """True when the zone combines two readers in a build that has them."""
    return cfg.get("readers", 1) > 1 and bool(zone.get("two_reader", 0))


class Eq:
    """dsg_eq: FIR, slicer, slicer error, delayed LMS, guards and carry-over.

    A build with two readers (cfg["readers"] == 2) also keeps the secondary's
    tap accumulators acc_sec and saved_sec, which are 0 and unused in a
    one-reader zone, so a one-reader zone gives exactly the one-reader results.
    """

    def __init__(self, cfg):
        self.lanes = cfg["lanes"]
        self.taps = cfg["taps"]
        self.cfg = cfg
        self.readers = cfg.get("readers", 1)
        self.sign_sign = cfg["lms"] == "sign_sign"
        self.center = (self.taps - 1) // 2
        # The FIR input window is cut from the last two clocks of samples
        assert self.taps <= 2 * self.lanes + 1, "FIR window longer than the sample history"
        self.fixed = {self.center - 1, self.center, self.center + 1}
        self.ctl = LoopControl()
        self.acc = [0] * self.taps
        self.saved = [0] * self.taps
        self.history = [0] * (2 * self.lanes)
        self.clip_history = [0] * (2 * self.lanes)
        # Secondary taps and input history, 0 in a one-reader zone
        self.acc_sec = [0] * self.taps
        self.saved_sec = [0] * self.taps
        self.sec_history = [0] * (2 * self.lanes)
        # ta_erase of the last three clocks, and the spans of the last two valid outputs
        self.erase_history = [0] * (TA_WINDOW - 1)
        self.spans = [0, 0]
        # FIR pipeline, one entry a stage: (y or products, valid, clip marks, window, target)
        self.fir = [None, None, None]
        self.out_valid = 0
        self.out_erasure = [0] * self.lanes
        self.out_sample = [0] * self.lanes
        self.out_level = [0] * self.lanes
        self.out_window = ([[0] * self.taps for _ in range(self.lanes)], None)
        # LMS pipeline
        self.lms = [None, None, None, None]
        self.events = []
        # Runaway guard
        self.run_flags_q = None
        self.run_n_q = None
        self.run_window = 0
        self.run_count = 0
        self.runaway = 0
        # Tone guard: limits, compare, group and clock stages, window and decision
        self.level_history = [[0] * self.lanes for _ in range(TONE_PERIOD // self.lanes)]
        self.tone_limits = (0, 0, 0, 0)
        self.tone_pipe = [None, None, None]
        self.tone_pos = 0
        self.tone_acc = 0
        self.tone_window_q = (0, 0, 0)
        self.tone_held = 0
        self.clock = 0

    def taps_now(self):
        return [a >> ACC_FRAC for a in self.acc]

    def outputs(self, ref_valid, ref_level):
        err = [sat(sample - (ref if valid else level), 8) for sample, ref, valid, level
               in zip(self.out_sample, ref_level, ref_valid, self.out_level)]
        out = {"eq_valid": self.out_valid, "eq_erasure": list(self.out_erasure),
               "eq_sample": list(self.out_sample), "eq_level": list(self.out_level),
               "eq_err": err, "acc": list(self.acc)}
        if self.readers > 1:
            out["acc_sec"] = list(self.acc_sec)
        return out

    def step(self, zone, glb, set_load, ctl, ta_active, dfe_valid, dfe_sample,
             dfe_erasure, ref_valid, ref_level, ta_erase=0, srv_hold=0, sec_sample=None,
             sec_erasure=None, fallback_start=0, fallback=0):
        """Advance one clock with the inputs of this clock; return this clock's outputs.

        Every argument is the value of the dsg_eq port of the same name in this clock:

        - zone, glb: the active set's zone and global dicts. Two-reader fields
          (two_reader, comb_tap_pri, comb_tap_sec) are read only when the build
          has two readers; a zone without them is a one-reader zone.
        - dfe_sample, dfe_erasure: the primary path's dsg_dfe outputs.
        - sec_sample, sec_erasure: the delay line's outputs, the secondary's
          corrected samples D bits late (None reads as 0). The unit zeroes them
          itself in a one-reader zone and while fallback is high, so pass them
          as the delay line gives them.
        - fallback_start: the pulse of the start clock s of a fallback.
        - fallback: the fallback register (high from s+1 until the end of a
          clock with the gate low or set_load).

        The returned dict holds the registered outputs of this clock (eq_valid,
        eq_erasure, eq_sample, eq_level, eq_err), the primary taps acc, in a
        two-reader build the secondary taps acc_sec, and runaway, tone and
        lms_enable. A one-reader build, or sec_sample None with no fallback
        flags, gives exactly the one-reader results.
        """
        t = self.clock
        out = self.outputs(ref_valid, ref_level)
        combine = two_reader_zone(self.cfg, zone)
        sec_live = combine and not fallback
        gate_fall = self.ctl.fall(ctl)
        gate_fall_revert = gate_fall and self.runaway
        fallback_revert = self.readers > 1 and gate_fall and bool(fallback)
        fallback_start = self.readers > 1 and bool(fallback_start)
        if set_load or ctl.restore or gate_fall_revert or fallback_start or fallback_revert:
            self.events.append(t)

        # Secondary input, zero in a one-reader zone and during a fallback
        if sec_live and sec_sample is not None:
            xs = list(sec_sample)
            xs_marks = [int(bool(e)) for e in sec_erasure] if sec_erasure is not None \
                else [0] * self.lanes
        else:
            xs = [0] * self.lanes
            xs_marks = [0] * self.lanes

        # Stage m: products from this clock's taps
        h = self.taps_now()
        seq = self.history + list(dfe_sample)
        first = 2 * self.lanes - self.taps + 1
        windows = [seq[first + lane:2 * self.lanes + lane + 1][::-1] for lane in range(self.lanes)]
        ys = [128 + sum(map(operator.mul, h, w)) for w in windows]
        sec_windows = None
        if self.readers > 1:
            sec_seq = self.sec_history + xs
            if any(sec_seq):
                sec_windows = [sec_seq[first + lane:2 * self.lanes + lane + 1][::-1]
                               for lane in range(self.lanes)]
                h_sec = [a >> ACC_FRAC for a in self.acc_sec]
                ys = [y + sum(map(operator.mul, h_sec, w)) for y, w in zip(ys, sec_windows)]

        # Widen the clip marks of both readers over the same input window
        flags = self.clip_history + [int(bool(e or m)) for e, m in zip(dfe_erasure, xs_marks)]
        clips = [int(any(flags[first + lane:2 * self.lanes + lane + 1]))
                 for lane in range(self.lanes)]
        stage0 = (ys, dfe_valid, clips, (windows, sec_windows),
                  (zone["g0"], zone["g1"], zone["g2"]))
        if dfe_valid:
            self.history = seq[self.lanes:]
            self.clip_history = flags[self.lanes:]
            if self.readers > 1:
                self.sec_history = (self.sec_history + xs)[self.lanes:]

        # Span of the output's own clock from ta_erase of its clocks m to m+3
        erase = self.erase_history + [int(bool(ta_erase))]
        self.erase_history = erase[1:]
        span = int(any(erase))

        # Stage m+3: slicer and marks into the output registers
        last = self.fir[2]
        if last is not None:
            ys3, valid3, clips3, windows3, target3 = last
            samples = [sat(y >> 8, 7) for y in ys3]
            reach = self.taps - 1
            erasure3 = [int(bool(clips3[lane] or span
                                 or (lane < reach and self.spans[0])
                                 or (lane < reach - self.lanes and self.spans[1])))
                        for lane in range(self.lanes)]
            if valid3:
                self.spans = [span, self.spans[0]]
            new_out = (valid3, erasure3, samples,
                       [slice_level(s, *target3) for s in samples], windows3)
        else:
            new_out = None
        self.fir = [stage0, self.fir[0], self.fir[1]]

        # Error clock t: register errors, enable and step
        tone = int(bool(ctl.data_field and zone["tone_window"] != 0 and self.tone_held))
        en = int(bool(out["eq_valid"] and ctl.gate and self.ctl.started and not ctl.hold
                      and not ctl.tap_hold and not glb["eq_freeze"] and not ta_active and not self.runaway
                      and not tone))
        errs = [err if (valid or ctl.data_field) and not mark else 0
                for err, valid, mark in zip(out["eq_err"], ref_valid, out["eq_erasure"])]
        mu = zone["eq_mu_trk"] if self.ctl.gear_count >= zone["eq_gear"] else zone["eq_mu_acq"]
        lms0 = (errs, en, mu, self.out_window, t, sec_live)
        out["runaway"] = self.runaway
        out["tone"] = tone
        out["lms_enable"] = en

        # Stage t+4: apply the update registered in clock t+3
        new_acc = list(self.acc)
        new_acc_sec = list(self.acc_sec)
        apply = self.lms[3]
        if apply is not None:
            u, leak, en4, err_clock, sec4 = apply
            live = not any(err_clock <= e <= t for e in self.events)
            if en4 and live:
                for i in range(self.taps):
                    if i not in self.fixed:
                        new_acc[i] = sat(self.acc[i] - u[i] - leak[i], ACC_W)

                # Every secondary tap adapts and leaks, none is constrained
                if sec4 is not None:
                    u_sec, leak_sec = sec4
                    new_acc_sec = [sat(a - du - dl, ACC_W)
                                   for a, du, dl in zip(self.acc_sec, u_sec, leak_sec)]

        # Stage t+3: gradient, step and leak
        stage3 = None
        if self.lms[2] is not None:
            sums, en2, mu2, err_clock, sec2 = self.lms[2]
            u = [(g << 10) >> mu2 for g in sums]
            if zone["eq_leak"] == 0:
                leak = [0] * self.taps
            else:
                leak = [a >> (zone["eq_leak"] + 8) for a in self.acc]
            sec3 = None
            if sec2 is not None:
                u_sec = [(g << 10) >> mu2 for g in sec2]
                if zone["eq_leak"] == 0:
                    leak_sec = [0] * self.taps
                else:
                    leak_sec = [a >> (zone["eq_leak"] + 8) for a in self.acc_sec]
                sec3 = (u_sec, leak_sec)
            stage3 = (u, leak, en2, err_clock, sec3)

        # Stage t+2 and t+1: lane sums and products
        stage2 = None
        if self.lms[1] is not None:
            products, en1, mu1, err_clock, sec1 = self.lms[1]
            sec_sums = None
            if sec1 is not None:
                sec_sums = [sum(column) for column in zip(*sec1)]
            stage2 = ([sum(column) for column in zip(*products)], en1, mu1, err_clock, sec_sums)
        stage1 = None
        if self.lms[0] is not None:
            errs0, en0, mu0, (windows0, sec_windows0), err_clock, sec_live0 = self.lms[0]
            products = []
            for lane in range(self.lanes):
                e = errs0[lane]
                if self.sign_sign:
                    sign = sgn(e)
                    products.append([sign * sgn(x) for x in windows0[lane]])
                else:
                    products.append([e * x for x in windows0[lane]])

            # Secondary products only while its update can be live
            sec_products = None
            if self.readers > 1 and sec_live0:
                if sec_windows0 is None:
                    sec_windows0 = [[0] * self.taps for _ in range(self.lanes)]
                sec_products = []
                for lane in range(self.lanes):
                    e = errs0[lane]
                    if self.sign_sign:
                        sign = sgn(e)
                        sec_products.append([sign * sgn(x) for x in sec_windows0[lane]])
                    else:
                        sec_products.append([e * x for x in sec_windows0[lane]])
            stage1 = (products, en0, mu0, err_clock, sec_products)
        self.lms = [lms0, stage1, stage2, stage3]

        # Carry-over of the taps, held through a servo wedge
        if srv_hold and not set_load:
            pass
        elif set_load:
            if combine:
                init = [zone["comb_tap_pri"][i] << ACC_FRAC for i in range(self.taps)]
                init_sec = [zone["comb_tap_sec"][i] << ACC_FRAC for i in range(self.taps)]
            else:
                init = [zone["tap_init"][i] << ACC_FRAC for i in range(self.taps)]
                init_sec = [0] * self.taps
            self.acc = list(init)
            self.saved = list(init)
            self.acc_sec = list(init_sec)
            self.saved_sec = list(init_sec)
        elif ctl.restore or gate_fall_revert:
            self.acc = list(self.saved)
            self.acc_sec = list(self.saved_sec)
        elif fallback_start:
            self.acc = [zone["tap_init"][i] << ACC_FRAC for i in range(self.taps)]
            self.acc_sec = [0] * self.taps
        elif fallback_revert:
            self.acc = list(self.saved)
            self.acc_sec = list(self.saved_sec)
        else:
            if self.ctl.rise(ctl):
                self.saved = list(self.acc)
                self.saved_sec = list(self.acc_sec)
            self.acc = new_acc
            self.acc_sec = new_acc_sec

        # Runaway guard
        if self.run_n_q is not None:
            n, data_field2, valid2 = self.run_n_q
            if not data_field2:
                self.run_window = 0
                self.run_count = 0
            elif valid2:
                following = (0 if self.run_window == 0 else self.run_count) + n
                self.run_count = following
                self.run_window = (self.run_window + 1) % RUNAWAY_WINDOW
                if following > zone["eq_err_limit"]:
                    self.runaway = 1
        if set_load or not ctl.gate:
            self.runaway = 0
        self.run_n_q = None
        if self.run_flags_q is not None:
            flags, data_field1, valid1 = self.run_flags_q
            self.run_n_q = (sum(flags), data_field1, valid1)
        flags = [int(bool(out["eq_valid"] and ctl.data_field and not out["eq_erasure"][lane]
                          and abs(out["eq_err"][lane]) > zone["eq_err_thresh"]))
                 for lane in range(self.lanes)]
        self.run_flags_q = (flags, ctl.data_field, out["eq_valid"])

        # Tone guard: decision from the window count of the last clock
        tone_on = zone["tone_window"] != 0
        _, hold_lim, rel_lim, win_last = self.tone_limits
        win_miss, win_done, field4 = self.tone_window_q
        if not field4 or not tone_on:
            self.tone_held = 0
        elif win_done:
            if win_miss * TONE_FRAC <= hold_lim * self.lanes:
                self.tone_held = 1
            elif win_miss * TONE_FRAC > rel_lim * self.lanes:
                self.tone_held = 0

        # Window position and count from the clock stage
        new_window_q = (win_miss, 0, 0)
        if self.tone_pipe[2] is not None:
            n3, field3, valid3 = self.tone_pipe[2]
            new_window_q = (win_miss, 0, field3)
            if not field3 or not tone_on:
                self.tone_pos = 0
                self.tone_acc = 0
            elif valid3:
                following = (0 if self.tone_pos == 0 else self.tone_acc) + n3
                last = self.tone_pos == win_last
                self.tone_acc = following
                self.tone_pos = 0 if last else (self.tone_pos + 1) & 0xFF
                if last:
                    new_window_q = (following, 1, field3)
        self.tone_window_q = new_window_q

        # Group and clock sums, and this clock's compare
        stage2 = None
        if self.tone_pipe[0] is not None:
            misses, field1, valid1 = self.tone_pipe[0]
            groups = [sum(misses[g:g + 4]) for g in range(0, self.lanes, 4)]
            stage2 = (groups, field1, valid1)
        stage3 = None
        if self.tone_pipe[1] is not None:
            groups, field2, valid2 = self.tone_pipe[1]
            stage3 = (sum(groups), field2, valid2)
        misses = [int(bool(out["eq_valid"] and level != earlier))
                  for level, earlier in zip(out["eq_level"], self.level_history[0])]
        self.tone_pipe = [(misses, ctl.data_field, out["eq_valid"]), stage2, stage3]
        if out["eq_valid"]:
            self.level_history = self.level_history[1:] + [list(out["eq_level"])]

        # Limits of the window, registered over two clocks
        lim_sum = self.tone_limits[0]
        tone_miss = zone_field(zone, "tone_miss")
        self.tone_limits = (tone_miss + zone_field(zone, "tone_hyst"),
                            tone_miss * zone["tone_window"], lim_sum * zone["tone_window"],
                            (zone["tone_window"] - 1) & 0xFF)

        # Output registers
        if new_out is not None:
            (self.out_valid, self.out_erasure, self.out_sample, self.out_level,
             self.out_window) = new_out
        self.ctl.advance(ctl)
        self.events = [e for e in self.events if e > t - 8]
        self.clock += 1
        return out


def run(cfg, sets, stimulus):
    """Run dsg_eq over per-clock stimulus; return one expected record per clock.

    sets is a list of zone-set dicts (SET_FIELDS and tap_init). Each stimulus
    record holds set, set_load, the loop_ctl fields, ta_active, dfe_valid and
    the per-lane lists erasure, sample, ref_valid and ref_level.
    """
    eq = Eq(cfg)
    records = []
    for s in stimulus:
        zone = sets[s["set"]]
        glb = {"eq_freeze": zone["eq_freeze"]}
        ctl = Ctl(**{name: s[name] for name in CTL_FIELDS})
        records.append(eq.step(zone, glb, s["set_load"], ctl, s["ta_active"], s["dfe_valid"],
                               s["sample"], s["erasure"], s["ref_valid"], s["ref_level"],
                               s.get("ta_erase", 0)))
    return records
