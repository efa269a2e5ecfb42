"""Closed-loop model of the read front end: front-end model, DFE, equalizer and loops."""

from model import acq_model, eq_model, fe_model, srv_model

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
    """dsg_srv in the closed loop, its wedges taking the samples as the loop makes them."""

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
        fresh = ReadFrontEnd(self.cfg, self.zone, self.glb, None, 0)
        fresh.clock = self.clock
        fresh.srv_events = self.srv_events
        fresh.load_clocks = self.load_clocks
        fresh.srv.wedges = self.srv.wedges
        fresh.set_valid = False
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
        if self.srv.state == srv_model.RUN:
            self.srv.wedge.add(dfe_out["dfe_sample"], srv_gate)
        srv_in = {"rst_n": 1, "gate": srv_gate, "gate_next": self.srv_sync[0],
                  "acq_idle": acq_idle, "wr_idle": 1, "set_valid": int(self.set_valid),
                  "fmt": srv_fmt, "step": srv_step, "res_busy": 0}
        srv_out = self.srv.step(self.clock, srv_in,
                                lambda t: (dfe_out["dfe_sample"], srv_gate))
        hold = srv_out["hold"]
        if srv_out["send"]:
            self.srv_events.append((self.clock, srv_out["result"]))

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
        self.acq.step(zone, glb, self.gate_sync[-1], 0, 0, 1, tim_out["corr"], eq_out,
                      srv_hold=hold)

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
                  "srv_result": srv_out["result"], "acq_idle": acq_idle}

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
        self.gate_sync = [read_gate_pin] + self.gate_sync[:-1]
        self.srv_sync = [servo_gate_pin] + self.srv_sync[:-1]
        self.clock += 1
        return record


def run(cfg, zone, glb, wave, phase_offset, gate_rise, gate_fall, clocks):
    """Closed loop from the zone load; gate_rise and gate_fall in clocks from play start."""
    model = ReadFrontEnd(cfg, zone, glb, wave, phase_offset)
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
    and loads (clock, zone, glb). The first set is loaded LEAD_CLOCKS before
    clock 0. resets holds (clock, domain, resend): the loop starts afresh in
    that clock, and resend, if not None, is the clock in which the host side's
    resend of the active set arrives.
    """
    model = ReadFrontEnd(cfg, zone, glb, plays[0][1], plays[0][2])
    starts = {clock: (wave, offset) for clock, wave, offset in plays}
    loaded = {clock: (z, g) for clock, z, g in loads}
    cleared = {clock: (domain, resend) for clock, domain, resend in resets}
    records = []
    pending = None
    for t in range(-LEAD_CLOCKS, clocks):
        if t in cleared:
            domain, resend = cleared[t]
            model = model.after_reset(domain)
            pending = None
            if resend is not None:
                loaded[resend] = (model.zone, model.glb)
        gate = int(any(rise <= t < fall for rise, fall in gates))
        servo_gate = int(any(rise <= t < fall for rise, fall in servo_gates))
        if t in starts and model.playing:
            raise ValueError(f"play restarted in clock {t} before the last one ended")

        # Hold a set that arrives during a wedge until the servo unit is idle again
        pending = loaded.get(t, pending)
        load = None
        if pending is not None and model.srv.state == srv_model.IDLE and not servo_gate:
            load, pending = pending, None
            model.load_clocks.append(t)
        record = model.step(gate, set_load=(t == -LEAD_CLOCKS), play=starts.get(t),
                            load=load, servo_gate_pin=servo_gate)
        if t >= 0:
            records.append(record)
    return records, model
