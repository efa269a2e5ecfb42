"""Closed-loop model of the read front end: front-end model, DFE, equalizer and loops."""

from model import acq_model, eq_model, fe_model, rd_model, srv_model

# Clocks the model runs with the zone set loaded before play starts
LEAD_CLOCKS = 16
GATE_SYNC = 2
# Reset values of the synchronizer's read and servo bits
READ_SYNC_RESET = 0
SERVO_SYNC_RESET = 1
# Wedge clocks between two looks for a wedge's result while its samples arrive
RESULT_RECHECK = 8


def servo_set(zone, glb):
    """Servo format and srv_step that travel with a zone set."""
    return glb.get("srv_fmt", srv_model.DEFAULT_FMT), zone.get("srv_step", 0x1000)


class GrowingWedge:
    """A taken wedge fed clock by clock from the closed loop.

    Every result of the unit comes at least 36 clocks after the last sample it
    depends on, so the wedge is computed again from the samples so far every
    few clocks and its result is taken from the first computation that has one.
    """

    def __init__(self, fmt, step, lanes):
        self.fmt, self.step, self.lanes = fmt, step, lanes
        self.samples = []
        self.gates = []
        self.final = None

    def add(self, sample, gate):
        self.samples.append(list(sample))
        self.gates.append(int(gate))
        if self.final is None and len(self.gates) % RESULT_RECHECK == 0:
            self.look()

    def look(self):
        wedge = srv_model.Wedge(self.fmt, self.step, self.lanes, self.samples, self.gates)
        if wedge.result_clock is not None:
            assert wedge.result_clock >= len(self.gates), "wedge result found too late"
            self.final = wedge

    @property
    def result_clock(self):
        return None if self.final is None else self.final.result_clock

    @property
    def result(self):
        return None if self.final is None else self.final.result


class LoopUnit(srv_model.Unit):
    """dsg_srv in the closed loop, its wedges taking the samples as the loop makes them.

    future(c0) gives the sample register and the gate register of the rise clock, which
    hold dfe_sample and srv_gate of the clock before.
    """

    def make_wedge(self, t, inputs, future):
        wedge = GrowingWedge(inputs["fmt"], inputs["step"], self.lanes)
        wedge.add(*future(t))
        return wedge


class ReadFrontEnd:
    """Runs the read front end per clock as the RTL does.

    Clock 0 is the clock in which the testbench starts the front-end model, so
    the codes of clock 0 give the samples of clock 1. The zone set is loaded
    LEAD_CLOCKS before clock 0.
    """

    def __init__(self, cfg, zone, glb, wave, phase_offset):
        self.cfg = cfg
        self.zone = zone
        self.glb = glb
        self.front_end = None if wave is None else fe_model.FrontEnd(wave, cfg["lanes"],
                                                                      phase_offset)
        self.dfe = eq_model.Dfe(cfg)
        self.eq = eq_model.Eq(cfg)
        self.tim = acq_model.Tim(cfg)
        self.agc = acq_model.Agc(cfg)
        self.acq = acq_model.Acq(cfg)
        self.gate_sync = [READ_SYNC_RESET] * GATE_SYNC
        self.srv_sync = [SERVO_SYNC_RESET] * GATE_SYNC
        self.srv = LoopUnit(cfg["lanes"])
        self.srv_sample_reg = [0] * cfg["lanes"]
        self.host_in_reset = 0
        self.chan_idle = 0
        self.zone_busy = 0
        self.srv_events = []
        self.load_clocks = []
        self.adc_valid = 0
        self.adc_sample = [0] * cfg["lanes"]
        self.clock = -LEAD_CLOCKS
        self.playing = False
        self.events = {}
        self.set_valid = True

    def after_reset(self, domain):
        """The loop as it leaves a channel ("chan") or host ("host") reset in this clock.

        Both resets clear the channel core and the set, and the unit then waits for a
        load. The testbench's front-end model is reset with the channel only, so a
        host reset leaves the play running.
        """
        fresh = type(self)(self.cfg, self.zone, self.glb, None, 0)
        fresh.clock = self.clock
        fresh.srv_events = self.srv_events
        fresh.load_clocks = self.load_clocks
        fresh.srv.wedges = self.srv.wedges
        fresh.set_valid = False
        fresh.host_in_reset = 1
        if domain == "host":
            fresh.front_end = self.front_end
            fresh.playing = self.playing
            fresh.adc_valid = self.adc_valid
            fresh.adc_sample = list(self.adc_sample)
        return fresh

    def step(self, read_gate_pin, start_play=False, set_load=False, play=None, load=None,
             servo_gate_pin=0):
        """One clock; returns this clock's record.

        play (wave, phase_offset) restarts the front-end model on another
        waveform, and load (zone, glb) makes that set active in this clock.
        """
        lanes = self.cfg["lanes"]
        if load is not None:
            self.zone, self.glb = load
            set_load = True
        if set_load:
            self.set_valid = True
        if play is not None:
            self.front_end = fe_model.FrontEnd(play[0], lanes, play[1])
            start_play = True
        zone, glb = self.zone, self.glb

        # Register outputs of this clock
        ctl = self.acq.loop_ctl()
        acq_out = dict(self.acq.outputs_reg)
        ref_valid, ref_level = self.acq.ref(zone, glb)
        dfe_out = self.dfe.outputs()
        tim_out = self.tim.outputs()
        agc_out = self.agc.outputs()
        codes = (tim_out["fe_phase"], agc_out["fe_gain"], dfe_out["fe_pole"])

        # Servo unit, with the read sequencer's idle register as its input
        srv_fmt, srv_step = servo_set(zone, glb)
        srv_gate = self.srv_sync[-1]
        acq_idle = self.acq.idle()
        wr_idle = 1
        sample_reg, gate_reg = list(self.srv_sample_reg), self.srv.gate_reg
        if self.srv.state == srv_model.RUN:
            self.srv.wedge.add(sample_reg, gate_reg)
        srv_in = {"rst_n": 1, "gate": srv_gate, "host_in_reset": self.host_in_reset,
                  "acq_idle": acq_idle, "wr_idle": wr_idle, "set_valid": int(self.set_valid),
                  "fmt": srv_fmt, "step": srv_step, "res_busy": 0}
        srv_out = self.srv.step(self.clock, srv_in, lambda t: (sample_reg, gate_reg))
        hold = srv_out["hold"]
        if srv_out["send"]:
            self.srv_events.append((self.clock, srv_out["result"]))
        self.chan_idle = int(acq_idle and wr_idle and srv_out["idle"])

        # Equalizer output of this clock, then every unit's registers
        eq_out = self.eq.step(zone, glb, int(set_load), ctl, dfe_out["ta_active"],
                              dfe_out["dfe_valid"], dfe_out["dfe_sample"],
                              dfe_out["dfe_erasure"], ref_valid, ref_level, dfe_out["ta_erase"],
                              srv_hold=hold)
        self.dfe.step(zone, int(set_load), ctl, self.adc_valid, self.adc_sample,
                      eq_out["eq_valid"], eq_out["eq_err"], glb, eq_out["eq_erasure"],
                      srv_hold=hold)
        self.tim.step(zone, int(set_load), ctl, dfe_out["ta_active"], self.adc_valid,
                      self.adc_sample, eq_out, srv_hold=hold)
        self.agc.step(zone, int(set_load), ctl, dfe_out["ta_active"], tim_out["corr"], eq_out,
                      srv_hold=hold, srv_gain=srv_fmt["gain"])
        self.acq.step(zone, glb, self.gate_sync[-1], 0, self.zone_busy, int(self.set_valid),
                      tim_out["corr"], eq_out, srv_hold=hold)

        # Events for reports
        if ctl.start and "start" not in self.events:
            self.events["start"] = self.clock
        if ctl.locked and "lock" not in self.events:
            self.events["lock"] = self.clock
        if self.acq.found is not None and "found" not in self.events:
            self.events["found"] = self.clock
            self.events["mark"] = self.acq.found["mark"]

        record = {"clock": self.clock, "fe_phase": codes[0], "fe_gain": codes[1],
                  "fe_pole": codes[2], "adc_valid": self.adc_valid,
                  "adc_sample": list(self.adc_sample), "ctl": ctl, "cap": acq_out,
                  "eq": eq_out, "state": self.acq.state,
                  "dfe_valid": dfe_out["dfe_valid"], "dfe_sample": list(dfe_out["dfe_sample"]),
                  "corr": tim_out["corr"], "ref_valid": ref_valid, "ref_level": ref_level,
                  "dfe_erasure": list(dfe_out["dfe_erasure"]), "ta_active": dfe_out["ta_active"],
                  "ta_erase": dfe_out["ta_erase"], "srv_gate": srv_gate, "srv_hold": hold,
                  "srv_idle": srv_out["idle"], "srv_send": srv_out["send"],
                  "srv_result": srv_out["result"], "acq_idle": acq_idle,
                  "chan_idle": self.chan_idle, "zone_busy": self.zone_busy,
                  "set_load": int(set_load)}

        # Front-end model: the codes of this clock give the next clock's samples
        if start_play:
            self.playing = True
            self.events.pop("play_end", None)
        if self.playing:
            word = self.front_end.step(*codes)
            if word is None:
                self.events["play_end"] = self.clock
                self.playing = False
                self.adc_valid = 0
                self.adc_sample = [0] * lanes
            else:
                self.adc_valid = 1
                self.adc_sample = word
        self.srv_sample_reg = list(dfe_out["dfe_sample"])
        self.gate_sync = [read_gate_pin] + self.gate_sync[:-1]
        self.srv_sync = [servo_gate_pin] + self.srv_sync[:-1]
        self.clock += 1
        return record


class TwoReaderFrontEnd(ReadFrontEnd):
    """The read front end of a build with two readers, in either kind of zone.

    wave is a list of one waveform per physical reader (None for a reader
    whose port reads 0). Both front ends start together at one phase and share
    adc_valid, and play ends for both at the first word that either cannot give.
    """

    def __init__(self, cfg, zone, glb, wave, phase_offset):
        super().__init__(cfg, zone, glb, None, phase_offset)
        count = rd_model.readers(cfg)
        lanes = cfg["lanes"]
        self.front_ends = self.make_front_ends(wave, phase_offset)
        self.dfes = [rd_model.ReaderDfe(cfg, r) for r in range(count)]
        self.dfe = self.dfes[0]
        self.correlators = [self.tim.correlator] + [acq_model.Correlator(lanes)
                                                    for _ in range(count - 1)]
        self.agc_sec = rd_model.AgcSec(cfg)
        self.delay = rd_model.DelayLine(cfg)
        self.rd = rd_model.RdCtl(cfg)
        self.adc_samples = [[0] * lanes for _ in range(count)]

    def make_front_ends(self, waves, phase_offset):
        count = rd_model.readers(self.cfg)
        waves = list(waves) if waves is not None else [None] * count
        waves += [None] * (count - len(waves))
        return [None if w is None else fe_model.FrontEnd(w, self.cfg["lanes"], phase_offset)
                for w in waves]

    def after_reset(self, domain):
        fresh = super().after_reset(domain)
        if domain == "host":
            fresh.front_ends = self.front_ends
            fresh.adc_samples = [list(x) for x in self.adc_samples]
        return fresh

    def step(self, read_gate_pin, start_play=False, set_load=False, play=None, load=None,
             servo_gate_pin=0):
        """One clock; returns this clock's record.

        play (waves, phase_offset) restarts the front ends on other waveforms, one
        per physical reader, and load (zone, glb) makes that set active in this clock.
        """
        lanes = self.cfg["lanes"]
        count = rd_model.readers(self.cfg)
        if load is not None:
            self.zone, self.glb = load
            set_load = True
        if set_load:
            self.set_valid = True
        if play is not None:
            self.front_ends = self.make_front_ends(play[0], play[1])
            start_play = True
        zone, glb = self.zone, self.glb
        first = rd_model.primary(zone, self.cfg)
        second = 1 - first if count > 1 else None
        two = rd_model.two_reader(zone, self.cfg)
        wait = rd_model.reader_wait(zone, self.cfg)

        # Register outputs of this clock, the roles applied after the DFEs
        ctl = self.acq.loop_ctl()
        acq_out = dict(self.acq.outputs_reg)
        ref_valid, ref_level = self.acq.ref(zone, glb)
        dfe_outs = [d.role_outputs(zone) for d in self.dfes]
        dfe_out = dfe_outs[first]
        corr_rd = [dict(c.corr) for c in self.correlators]
        self.tim.correlator = self.correlators[first]
        tim_out = self.tim.outputs()
        agc_out = self.agc.outputs()
        gains = [agc_out["fe_gain"]] * count
        if count > 1:
            gains[second] = self.agc_sec.sec_gain()
        poles = [o["fe_pole"] for o in dfe_outs]
        ta_active_rd = [o["ta_active"] for o in dfe_outs]
        ta_erase_rd = [o["ta_erase"] for o in dfe_outs]
        ta_active, ta_erase = self.rd.joined(zone, ta_active_rd, ta_erase_rd)
        fallback = self.rd.fallback
        fallback_start = self.rd.start_pulse(zone, ctl, ta_active_rd)

        # Servo unit, with the read sequencer's idle register as its input
        srv_fmt, srv_step = servo_set(zone, glb)
        srv_gate = self.srv_sync[-1]
        acq_idle = self.acq.idle()
        wr_idle = 1
        sample_reg, gate_reg = list(self.srv_sample_reg), self.srv.gate_reg
        if self.srv.state == srv_model.RUN:
            self.srv.wedge.add(sample_reg, gate_reg)
        srv_in = {"rst_n": 1, "gate": srv_gate, "host_in_reset": self.host_in_reset,
                  "acq_idle": acq_idle, "wr_idle": wr_idle, "set_valid": int(self.set_valid),
                  "fmt": srv_fmt, "step": srv_step, "res_busy": 0}
        srv_out = self.srv.step(self.clock, srv_in, lambda t: (sample_reg, gate_reg))
        hold = srv_out["hold"]
        srv_result = srv_out["result"]
        if srv_out["send"]:
            srv_result = dict(srv_result, reader=first)
            self.srv_events.append((self.clock, srv_result))
        self.chan_idle = int(acq_idle and wr_idle and srv_out["idle"])

        # Secondary through the delay line
        if count > 1:
            sec_out = dfe_outs[second]
            sec_sample, sec_erasure = self.delay.step(zone, dfe_out["dfe_valid"],
                                                      sec_out["dfe_sample"],
                                                      sec_out["dfe_erasure"])
        else:
            sec_sample, sec_erasure = [0] * lanes, [0] * lanes

        # Equalizer output of this clock, then every unit's registers
        eq_out = self.eq.step(zone, glb, int(set_load), ctl, ta_active, dfe_out["dfe_valid"],
                              dfe_out["dfe_sample"], dfe_out["dfe_erasure"], ref_valid,
                              ref_level, ta_erase, srv_hold=hold, sec_sample=sec_sample,
                              sec_erasure=sec_erasure, fallback_start=fallback_start,
                              fallback=fallback)
        for reader, dfe in enumerate(self.dfes):
            dfe.role_step(zone, int(set_load), ctl, self.adc_valid, self.adc_samples[reader],
                          eq_out["eq_valid"], eq_out["eq_err"], glb, eq_out["eq_erasure"],
                          hold, wait, fallback)
        self.tim.step(zone, int(set_load), ctl, ta_active, self.adc_valid,
                      self.adc_samples[first], eq_out, srv_hold=hold, wait=wait)
        for reader in range(count):
            if reader != first:
                self.correlators[reader].step(self.adc_valid, self.adc_samples[reader])
        self.agc.step(zone, int(set_load), ctl, ta_active, tim_out["corr"], eq_out,
                      srv_hold=hold, srv_gain=srv_fmt["gain"], wait=wait)
        if count > 1:
            self.agc_sec.step(zone, int(set_load), ctl, corr_rd[second], fallback_start,
                              fallback, sec_out["dfe_sample"], sec_out["dfe_erasure"],
                              self.agc.en, two, srv_hold=hold)
        self.acq.step(zone, glb, self.gate_sync[-1], 0, self.zone_busy, int(self.set_valid),
                      tim_out["corr"], eq_out, srv_hold=hold, wait=wait)
        self.rd.step(zone, int(set_load), ctl, corr_rd, ta_active_rd, fallback_start)

        # Events for reports
        if ctl.start and "start" not in self.events:
            self.events["start"] = self.clock
        if ctl.locked and "lock" not in self.events:
            self.events["lock"] = self.clock
        if self.acq.found is not None and "found" not in self.events:
            self.events["found"] = self.clock
            self.events["mark"] = self.acq.found["mark"]
        if fallback_start and "fallback" not in self.events:
            self.events["fallback"] = self.clock

        record = {"clock": self.clock, "fe_phase": tim_out["fe_phase"], "fe_gain": gains[0],
                  "fe_pole": poles[0], "fe_gain_rd": gains, "fe_pole_rd": poles,
                  "adc_valid": self.adc_valid, "adc_sample": list(self.adc_samples[0]),
                  "adc_sample_rd": [list(x) for x in self.adc_samples], "ctl": ctl,
                  "cap": acq_out, "eq": eq_out, "state": self.acq.state,
                  "dfe_valid": dfe_out["dfe_valid"], "dfe_sample": list(dfe_out["dfe_sample"]),
                  "corr": tim_out["corr"], "corr_rd": corr_rd, "ref_valid": ref_valid,
                  "ref_level": ref_level, "dfe_erasure": list(dfe_out["dfe_erasure"]),
                  "ta_active": ta_active, "ta_erase": ta_erase, "ta_active_rd": ta_active_rd,
                  "sec_sample": sec_sample, "sec_erasure": sec_erasure,
                  "fallback_start": fallback_start, "fallback": fallback,
                  "rd_info": dict(self.rd.info), "rd_mode": (first, two), "srv_gate": srv_gate, "srv_hold": hold,
                  "srv_idle": srv_out["idle"], "srv_send": srv_out["send"],
                  "srv_result": srv_result, "acq_idle": acq_idle,
                  "chan_idle": self.chan_idle, "zone_busy": self.zone_busy,
                  "set_load": int(set_load)}

        # Front ends: the codes of this clock give the next clock's samples
        if start_play:
            self.playing = True
            self.events.pop("play_end", None)
        if self.playing:
            words = [None if f is None else f.step(tim_out["fe_phase"], gains[r], poles[r])
                     for r, f in enumerate(self.front_ends)]
            ended = any(f is not None and w is None for f, w in zip(self.front_ends, words))
            if ended or all(f is None for f in self.front_ends):
                self.events["play_end"] = self.clock
                self.playing = False
                self.adc_valid = 0
                self.adc_samples = [[0] * lanes for _ in range(count)]
            else:
                self.adc_valid = 1
                self.adc_samples = [[0] * lanes if w is None else w for w in words]
        self.adc_sample = list(self.adc_samples[0])
        self.srv_sample_reg = list(dfe_out["dfe_sample"])
        self.gate_sync = [read_gate_pin] + self.gate_sync[:-1]
        self.srv_sync = [servo_gate_pin] + self.srv_sync[:-1]
        self.clock += 1
        return record


def front_end_class(wave):
    """TwoReaderFrontEnd for a list of waveforms, one per reader, else ReadFrontEnd."""
    return TwoReaderFrontEnd if isinstance(wave, (list, tuple)) else ReadFrontEnd


def run_two(cfg, zone, glb, waves, phase_offset, gate_rise, gate_fall, clocks):
    """run() with one waveform per physical reader."""
    return run(cfg, zone, glb, list(waves), phase_offset, gate_rise, gate_fall, clocks)


def sector_readers(records):
    """Reader status and no_sums of every sector record, at its close or last beat.

    A sector that never started reads 0 in both amplitudes and in fallback, with
    primary and two_reader of the active set.
    """
    out = []
    started = False
    for r in records:
        cap = r["cap"]
        if cap["open"]:
            started = False
        if r["ctl"].start:
            started = True
        if not (cap["close"] or cap["last"]):
            continue
        first, two = r.get("rd_mode", (0, 0))
        info = {"amp0": 0, "amp1": 0, "primary": first, "two_reader": two, "fallback": 0}
        if started and "rd_info" in r:
            info = dict(r["rd_info"])
        out.append({"clock": r["clock"], "rd_info": info, "no_sums": info["fallback"]})
    return out


def run(cfg, zone, glb, wave, phase_offset, gate_rise, gate_fall, clocks):
    """Closed loop from the zone load; gate_rise and gate_fall in clocks from play start."""
    model = front_end_class(wave)(cfg, zone, glb, wave, phase_offset)
    records = []
    for t in range(-LEAD_CLOCKS, clocks):
        gate = int(gate_rise <= t < gate_fall)
        record = model.step(gate, start_play=(t == 0), set_load=(t == -LEAD_CLOCKS))
        if t >= 0:
            records.append(record)
    return records, model


def run_plan(cfg, zone, glb, clocks, plays, gates, loads=(), servo_gates=(), resets=()):
    """Closed loop over several plays, gates and set loads, in clocks from the first play.

    plays holds (clock, wave, phase_offset), gates and servo_gates (rise, fall)
    and loads (clock, zone, glb), the clock in which the set arrives in the
    channel domain. The first set is loaded LEAD_CLOCKS before clock 0.

    resets holds (clock, domain, resend) or (clock, domain, resend, release):
    the loop starts afresh in that clock, resend, if not None, is the clock in
    which the host side's resend of the active set arrives, and release is the
    clock in which the crossings' channel end leaves reset. Without release,
    host_in_reset falls two clocks before the next set arrives, the latest that
    still lets the set land at once. No servo outcome depends on that clock,
    because the set stays invalid until the crossings are out of reset.
    """
    model = front_end_class(plays[0][1])(cfg, zone, glb, plays[0][1], plays[0][2])
    starts = {clock: (wave, offset) for clock, wave, offset in plays}
    loaded = {clock: (z, g) for clock, z, g in loads}
    cleared = {reset[0]: (reset[1], reset[2], reset[3] if len(reset) > 3 else None)
               for reset in resets}
    records = []
    pending = None
    release = None
    for t in range(-LEAD_CLOCKS, clocks):
        if t in cleared:
            domain, resend, release = cleared[t]
            model = model.after_reset(domain)
            pending = None
            if resend is not None:
                loaded[resend] = (model.zone, model.glb)
            if release is None:
                arrivals = [clock for clock in loaded if clock > t]
                release = min(arrivals) - 2 if arrivals else clocks
        if release is not None and t >= release:
            model.host_in_reset = 0
            release = None
        gate = int(any(rise <= t < fall for rise, fall in gates))
        servo_gate = int(any(rise <= t < fall for rise, fall in servo_gates))
        if t in starts and model.playing:
            raise ValueError(f"play restarted in clock {t} before the last one ended")

        # Load a pending set in a clock that follows a clock with chan_idle high
        pending = loaded.get(t, pending)
        load = None
        if pending is not None and model.chan_idle:
            load, pending = pending, None
            model.load_clocks.append(t)
        model.zone_busy = int(pending is not None)
        record = model.step(gate, set_load=(t == -LEAD_CLOCKS), play=starts.get(t),
                            load=load, servo_gate_pin=servo_gate)
        if t >= 0:
            records.append(record)
    return records, model
