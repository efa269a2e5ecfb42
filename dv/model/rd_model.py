"""Bit-exact per-clock model of the two-reader units."""

from model import acq_model, eq_model
from model.eq_model import LoopControl

GAIN_FRAC = 12
GAIN_ACC_W = 20
# Clocks from dfe_sample to the loops' error register, the depth of the eq pipeline
OWN_DELAY = 4
AMP_MAX = 255


def readers(cfg):
    """Reader count of a build: 2 in the large build, 1 in the small one."""
    return cfg.get("readers", 2 if cfg["lanes"] == 8 else 1)


def two_reader(zone, cfg):
    return int(readers(cfg) > 1 and bool(zone.get("two_reader", 0)))


def primary(zone, cfg):
    return int(zone.get("primary", 0)) if readers(cfg) > 1 else 0


def reader_wait(zone, cfg):
    """W, the clocks the sum pairs corrected primary with uncorrected secondary samples."""
    if not two_reader(zone, cfg):
        return 0
    return -(-zone.get("rd_delay", 0) // cfg["lanes"])


def tone_amplitude(corr):
    """min(M >> 1, 255) of the section Gain step, from one reader's corr."""
    a, b = abs(corr["in_phase"]), abs(corr["quadrature"])
    mx, mn = max(a, b), min(a, b)
    return min(max(mx, mx - (mx >> 3) + (mn >> 1)) >> 1, AMP_MAX)


class ReaderDfe(eq_model.Dfe):
    """dsg_dfe of one physical reader, in the role that the active set gives it."""

    def __init__(self, cfg, reader):
        super().__init__(cfg)
        self.cfg = cfg
        self.reader = reader
        blank = {"dfe_sample": [0] * self.lanes, "dfe_erasure": [0] * self.lanes}
        self.own = [blank] * OWN_DELAY

    def is_primary(self, zone):
        return readers(self.cfg) == 1 or self.reader == primary(zone, self.cfg)

    def role_outputs(self, zone):
        out = self.outputs()
        if not self.is_primary(zone) and not two_reader(zone, self.cfg):
            out.update(fe_pole=zone["pole_code"], ta_active=0, ta_erase=0,
                       dfe_erasure=[0] * self.lanes)
        return out

    def role_step(self, zone, set_load, ctl, adc_valid, adc_sample, eq_valid, eq_err, glb,
                  eq_erasure, srv_hold, wait, fallback):
        waited = self.ctl.gear_count >= wait
        own = self.own[0]
        self.own = self.own[1:] + [self.outputs()]
        if self.is_primary(zone):
            self.step(zone, set_load, ctl, adc_valid, adc_sample, int(bool(eq_valid and waited)),
                      eq_err, glb, eq_erasure, srv_hold=srv_hold)
            return

        # Secondary: own coefficient, own samples as the error and one shift for both gears
        two = two_reader(zone, self.cfg)
        shift = zone.get("sec_ofs_shift", 0)
        view = dict(zone, asym_a=zone.get("sec_asym_a", 0), dfe_acq=shift, dfe_trk=shift)
        detector = dict(glb or {}, ta_enable=(glb or {}).get("ta_enable", 0) if two else 0)
        live = int(bool(eq_valid and waited and two and not fallback))
        self.step(view, set_load, ctl, adc_valid, adc_sample, live, own["dfe_sample"], detector,
                  own["dfe_erasure"], srv_hold=srv_hold)
        if not two:
            # Keep the detector clear, so it starts from rest in the next two-reader zone
            self.ta_state = self.ta_erase = self.ta_quiet = self.ta_retrip = 0
            self.pole = zone["pole_code"]
            self.pole_count = self.pole_flag = self.pole_return = 0


class DelayLine:
    """dsg_rd_delay: D = rd_delay bits from whole-clock registers and a lane rotation."""

    def __init__(self, cfg):
        self.lanes = cfg["lanes"]
        depth = 15 // self.lanes + 2
        self.samples = [[0] * self.lanes for _ in range(depth)]
        self.marks = [[0] * self.lanes for _ in range(depth)]

    def step(self, zone, valid, sample, erasure):
        """This clock's output, then the history shift of a valid clock."""
        lanes = self.lanes
        delay = zone.get("rd_delay", 0)
        q, r = delay // lanes, delay % lanes
        out = []
        for words, now in ((self.samples, sample), (self.marks, erasure)):
            seq = words + [list(now)]
            newer, older = seq[-1 - q], seq[-2 - q]
            out.append([newer[l - r] if l >= r else older[l - r + lanes] for l in range(lanes)])
        if valid:
            self.samples = self.samples[1:] + [list(sample)]
            self.marks = self.marks[1:] + [[int(bool(m)) for m in erasure]]
        return out[0], out[1]


class RdCtl:
    """dsg_rd_ctl: fallback, the joined asperity outputs and the reader status."""

    def __init__(self, cfg):
        self.cfg = cfg
        self.count = readers(cfg)
        self.fallback = 0
        self.corr_q = [{"valid": 0, "tone": 0, "whole": 0, "in_phase": 0,
                        "quadrature": 0}] * self.count
        self.seen = 0
        self.gate_q = 0
        self.info = {"amp0": 0, "amp1": 0, "primary": 0, "two_reader": 0, "fallback": 0}

    def joined(self, zone, ta_active_rd, ta_erase_rd):
        """ta_active and ta_erase of the loops, the secondary masked where it has no say."""
        first = primary(zone, self.cfg)
        active, erase = ta_active_rd[first], ta_erase_rd[first]
        if self.count > 1 and two_reader(zone, self.cfg) and not self.fallback:
            active = active or ta_active_rd[1 - first]
            erase = erase or ta_erase_rd[1 - first]
        return int(bool(active)), int(bool(erase))

    def start_pulse(self, zone, ctl, ta_active_rd):
        """fallback_start of this clock."""
        if not two_reader(zone, self.cfg):
            return 0
        second = 1 - primary(zone, self.cfg)
        busy = ta_active_rd[second] or self.seen
        return int(bool(ctl.start and (not self.corr_q[second]["tone"] or busy)))

    def step(self, zone, set_load, ctl, corr_rd, ta_active_rd, start):
        """End of the clock, with this clock's fallback_start."""
        first = primary(zone, self.cfg)
        two = two_reader(zone, self.cfg)
        if two:
            self.seen = int(bool(ctl.gate and (self.seen or ta_active_rd[1 - first])))
        else:
            self.seen = 0

        # Reader status: cleared at the gate rise, filled in the start clock
        if ctl.gate and not self.gate_q:
            self.info = {"amp0": 0, "amp1": 0, "primary": first, "two_reader": two,
                         "fallback": 0}
        if ctl.start:
            amps = [tone_amplitude(c) for c in self.corr_q] + [0]
            self.info = {"amp0": amps[0], "amp1": amps[1] if self.count > 1 else 0,
                         "primary": first, "two_reader": two, "fallback": start}

        if set_load or not ctl.gate:
            self.fallback = 0
        elif start:
            self.fallback = 1
        self.corr_q = [dict(c) for c in corr_rd]
        self.gate_q = int(bool(ctl.gate))
        return start


class AgcSec:
    """dsg_agc_sec: the secondary's gain step and its amplitude loop."""

    def __init__(self, cfg):
        self.lanes = cfg["lanes"]
        self.ctl = LoopControl()
        self.gain_acc = 0
        self.saved = 0
        self.mxmn_q = None
        self.m_q = None
        self.gstep_q = 0
        self.start_q = [0, 0]
        self.own = [([0] * self.lanes, [0] * self.lanes)] * OWN_DELAY
        self.err_q = None
        self.esum_q = None
        self.events = []
        self.clock = 0

    def sec_gain(self):
        return self.gain_acc >> GAIN_FRAC

    def step(self, zone, set_load, ctl, corr, fallback_start, fallback, sec_sample, sec_erasure,
             primary_en, two, srv_hold=0):
        t = self.clock
        if set_load or ctl.restore:
            self.events.append(t)

        # Write: asum of clock t-2, step two clocks after the start
        upd, dg = 0, 0
        if self.esum_q is not None:
            asum, en, err_clock = self.esum_q
            live = not any(err_clock <= e <= t for e in self.events)
            if en and live:
                upd = 1
                dg = (asum << 8) >> zone.get("sec_agc_shift", 0)
        stp = self.start_q[1]
        new_acc = self.gain_acc - upd * dg + stp * self.gstep_q * (1 << GAIN_FRAC)
        new_acc = min(max(new_acc, 0), (1 << GAIN_ACC_W) - 1)

        if srv_hold and not set_load:
            pass
        elif set_load:
            self.gain_acc = zone.get("sec_gain_init", 0) << GAIN_FRAC
            self.saved = self.gain_acc
        elif ctl.restore:
            self.gain_acc = self.saved
        else:
            if self.ctl.rise(ctl):
                self.saved = self.gain_acc
            self.gain_acc = new_acc

        # Amplitude error of the samples of clock t-4
        samples, marks = self.own[0]
        self.own = self.own[1:] + [(list(sec_sample), [int(bool(m)) for m in sec_erasure])]
        target = zone.get("sec_amp_target", 0)
        errs = [0 if mark else abs(x) - target for x, mark in zip(samples, marks)]
        new_esum = None
        if self.err_q is not None:
            parts, en, err_clock = self.err_q
            new_esum = (sum(parts), en, err_clock)
        self.err_q = (errs, int(bool(primary_en and two and not fallback)), t)
        self.esum_q = new_esum

        # Step pipeline as the primary's
        if self.m_q is not None:
            m = self.m_q
            self.gstep_q = 0 if m == 0 else (1025 - acq_model.log_code(min(m, 65535)) + 2) >> 2
        if self.mxmn_q is not None:
            mx, mn = self.mxmn_q
            self.m_q = max(mx, mx - (mx >> 3) + (mn >> 1))
        a, b = abs(corr["in_phase"]), abs(corr["quadrature"])
        self.mxmn_q = (max(a, b), min(a, b))
        self.start_q = [int(bool(ctl.start and two and not fallback_start)), self.start_q[0]]

        self.ctl.advance(ctl)
        self.events = [e for e in self.events if e > t - 8]
        self.clock += 1
