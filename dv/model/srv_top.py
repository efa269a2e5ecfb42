"""Servo wedges in the top-level scenarios: waveforms, plans and expected results."""

import math

import numpy as np

from model import (frontend, records, regmap, srv_model, srv_wedge, top_vectors, waveform,
                   write_model)

# Wedge placement on the channel-bit grid
LEAD_CLOCKS = 16
START_BIT = 16
TAIL_CLOCKS = 24
# Servo bits the gate stays high past burst D
GATE_TAIL_BITS = 4
# Preamble tone peak at the port in ADC steps at srv_gain 128
PEAK_LSB = 14.0
SERVO_SNR_DB = 30.0
# Clocks after a result's send at which its register check starts, and its length
CHECK_DELAY = 40
CHECK_CLOCKS = 240
# Clocks from a servo gate's fall by which its result has been sent
RESULT_CLOCKS = 60
# Channel clocks between a servo gate's fall and the next servo gate's rise
SERVO_GAP = 64
# Channel clocks from a ZONE_SEL write to the set's arrival, and the window of a status poll
BUNDLE_CLOCKS = 80
POLL_CLOCKS = 300
# Clocks from a write gate to the first bit written, at most, and that the gate stays high
# after the last bit
WRITE_START = 8
WRITE_TAIL = 16
# Channel clocks before a reset within which a sent result is still in the crossing, and the
# clocks after which it has surely left it
LOST_CLOCKS = 4
LEFT_CLOCKS = 40

# Wedge clocks at the previous gain that srv_settle must cover, the lowest srv_settle and
# the lowest srv_pre_len
SETTLE_CLOCKS = 6
SETTLE_LOW = 10
PRE_LOW = 32
# Samples per servo bit of the inner zone
INNER_RATIO = 4


def candidate_reach(window):
    """K, the candidate places either side of the SAM's expected place."""
    return (window + 2) // 4


def shortest_preamble(fmt):
    """Shortest srv_pre_len for the format's settle, DFT window and SAM window."""
    return fmt["settle"] + fmt["dft_len"] + 4 * candidate_reach(fmt["sam_window"]) + 2


def inner_fmt(lanes):
    """The shortest preamble at 4 samples per servo bit, with a SAM window of 5 (K = 1)."""
    settle = max(SETTLE_LOW, SETTLE_CLOCKS * lanes // INNER_RATIO)
    fmt = dict(srv_model.DEFAULT_FMT, settle=settle, dft_len=12, sam_window=5)
    fmt["pre_len"] = max(PRE_LOW, shortest_preamble(fmt))
    return fmt


def step_of(samples_per_bit):
    return srv_wedge.step_code(samples_per_bit)


class WedgePlay:
    """One servo wedge behind its own lead-in, rendered at 128 phases per channel bit.

    The head sits offset tracks from the centre of track. start is the servo
    bit of the preamble that the first preamble-clock sample falls on.
    drop_bit, in servo bits from the first preamble bit, lowers the gate early.
    sam overrides the written SAM pattern. gate_delay moves the gate by whole
    clocks from the first preamble clock. asperity (start, height, rise, decay)
    adds a thermal asperity in waveform units, its start in channel bits from
    the first preamble clock and possibly negative.
    """

    def __init__(self, cfg, fmt, samples_per_bit, seed, track=0, offset=0.0, wedge_no=0,
                 start=0.25, ppm=0.0, snr_db=SERVO_SNR_DB, peak_lsb=PEAK_LSB, sam=None,
                 drop_bit=None, gate_delay=0, lead_clocks=LEAD_CLOCKS, asperity=None):
        lanes = cfg["lanes"]
        self.cfg, self.fmt, self.ratio = cfg, fmt, samples_per_bit
        self.track, self.offset, self.wedge_no = track, offset, wedge_no
        mag, places = srv_wedge.magnetization(fmt, track, wedge_no, offset, sam)
        self.places = places
        self.start_bit = START_BIT
        lead_bits = START_BIT + lanes * lead_clocks
        end_bit = places["end"] + GATE_TAIL_BITS
        wedge_channel = math.ceil((end_bit - start) * samples_per_bit)
        count = lead_bits + wedge_channel + TAIL_CLOCKS * lanes
        count += (-count) % lanes

        # Servo bit of every point of the 128-phase grid
        grid = np.arange(count * waveform.OVERSAMPLE) / waveform.OVERSAMPLE
        servo_time = start + (grid - lead_bits) * (1.0 + ppm * 1e-6) / samples_per_bit
        peak = peak_lsb * waveform.WAVE_PER_LSB / 2.0 ** ((fmt["gain"] - 128) / 32.0)
        wave = peak * srv_wedge.readback(mag, servo_time)
        if snr_db is not None:
            rng = np.random.default_rng(seed)
            wave += waveform.bandlimited_noise(count, peak * 10.0 ** (-snr_db / 20.0), rng)
        if asperity is not None:
            begin, height, rise, decay = asperity
            wave += waveform.asperity(count, lead_bits + begin, height, rise, decay)
        self.wave = np.rint(wave).astype(np.int64)
        self.phase_offset = 128 * START_BIT

        # Clocks from the play's start
        def clock_of(servo_bit):
            channel = lead_bits + (servo_bit - start) * samples_per_bit
            return 1 + int(channel - START_BIT) // lanes

        self.preamble_offset = lead_clocks + 1
        self.gate_offset = self.preamble_offset + gate_delay
        fall_bit = end_bit if drop_bit is None else drop_bit
        self.fall_offset = clock_of(fall_bit)
        self.play_clocks = (count - START_BIT) // lanes


class ServoPlan(top_vectors.Plan):
    """Reads, wedges, commits and bare gates of one scenario, in clocks from the first play.

    A bare read gate has no play of its own and is placed within a wedge or a
    read. A bare servo gate rises during a read.
    """

    def __init__(self, cfg, zone, glb, zone_index):
        super().__init__(cfg, zone, glb, zone_index)
        self.wedges = []
        self.bare_reads = []
        self.bare_servo = []
        self.order = []
        self.pes_rising = False
        self.busy_reads = []
        self.commit_polls = []
        self.resets = []
        self.scripts = []
        self.script_loads = []
        self.writes = []
        self.refused_servo = []
        # Called with the plan once the model has run
        self.after_run = None

    def read(self, read):
        super().read(read)
        self.order.append(("read", read))

    def wedge(self, wedge):
        wedge.play_clock = self.clock
        wedge.gate_rise = self.clock + wedge.gate_offset
        wedge.gate_fall = self.clock + wedge.fall_offset
        self.wedges.append(wedge)
        # Leave room for the result's register check before anything else starts
        after = wedge.fall_offset + RESULT_CLOCKS + CHECK_DELAY + CHECK_CLOCKS
        self.clock += max(wedge.play_clocks, after, wedge.fall_offset + SERVO_GAP)
        self.clock += top_vectors.PLAY_MARGIN
        return wedge

    def commit_during(self, wedge, zone, glb, zone_index, epoch, delay, old_index, old_epoch):
        """Write ZONE_SEL delay clocks into a wedge and find the commit busy, then poll it.

        The set arrives in the model BUNDLE_CLOCKS after the write starts and waits there
        for the servo unit. The first window runs past the wedge's result check, so the
        codes stay masked over the load.
        """
        start = wedge.gate_rise + delay
        poll = self.clock
        self.commits.append((start, poll, zone, glb, zone_index, epoch))
        self.busy_reads.append((start, old_index, old_epoch))
        self.commit_polls.append((poll, poll + POLL_CLOCKS, zone_index, epoch))
        self.extra_entries.append((zone_index, zone))
        self.clock += POLL_CLOCKS + top_vectors.PLAY_MARGIN

    def wedge_at(self, wedge, rise):
        """Place a wedge so that its gate rises in clock rise."""
        self.clock = rise - wedge.gate_offset
        return self.wedge(wedge)

    def reset(self, domain, clock, hold, quiet_end, resend=None):
        """Pull the channel ("chan") or host ("host") reset for hold clocks of its domain.

        No loop field is compared from clock to quiet_end. resend is the clock in
        which the model loads the set that the host side sends again.
        """
        self.resets.append((clock, domain, hold, quiet_end, resend))

    def script(self, start, end, lines, load=None):
        """A register script in clocks start to end; load (clock, zone, glb) goes to the model."""
        self.scripts.append((start, end, lines))
        if load is not None:
            self.script_loads.append(load)

    def bare_read(self, rise, fall):
        self.bare_reads.append((rise, fall))
        self.order.append(("bare", (rise, fall)))

    def servo_gate(self, rise, fall):
        self.bare_servo.append((rise, fall))

    def write(self, rise, host_words, zone, glb):
        """A write sector of host_words from a write gate in clock rise; returns its fall."""
        bits, codes = write_model.sector(host_words, zone, glb)
        fall = rise + WRITE_START + -(-bits.size // self.cfg["lanes"]) + WRITE_TAIL
        self.writes.append((rise, fall, host_words, bits, codes))
        return fall

    def servo_refused(self, rise, fall):
        """A servo gate that the write path's idle register makes the unit refuse.

        The closed-loop model has no write path, so the gate goes to the servo
        unit's model alone, with wr_idle low, and not to the loop.
        """
        self.refused_servo.append((rise, fall))

    def run(self):
        self.clocks = self.clock
        plays = sorted([(r.play_clock, r.wave, r.phase_offset) for r in self.reads]
                       + [(w.play_clock, w.wave, w.phase_offset) for w in self.wedges],
                       key=lambda p: p[0])
        gates = [(r.gate_rise, r.gate_fall) for r in self.reads] + self.bare_reads
        servo = [(w.gate_rise, w.gate_fall) for w in self.wedges] + self.bare_servo
        during = {start for start, _, _ in self.busy_reads}
        loads = [(start + BUNDLE_CLOCKS if start in during else (start + end) // 2, zone, glb)
                 for start, end, zone, glb, _, _ in self.commits]
        loads += self.script_loads
        resets = [(clock, domain, resend) for clock, domain, _, _, resend in self.resets]
        self.records, self.model = frontend.run_plan(self.cfg, self.zone, self.glb, self.clocks,
                                                     plays, gates, loads, servo, resets)
        if self.after_run is not None:
            self.after_run(self)
        return self.records


def read_outcomes(plan):
    """Expected records of every read gate in gate order, reads and bare gates alike."""
    reads = [item for kind, item in plan.order if kind == "read"]
    saved = plan.reads
    plan.reads = reads
    outcomes, captured = top_vectors.sector_outcomes(plan)
    plan.reads = saved
    expected = records.Scenario()
    index = 0
    results = []
    rises = sorted([(r.gate_rise, "read", r) for r in reads]
                   + [(rise, "bare", (rise, fall)) for rise, fall in plan.bare_reads],
                   key=lambda item: item[0])
    for _, kind, item in rises:
        if kind == "read":
            rec = captured.records[index]
            rec.seq = expected._next()
            expected.records.append(rec)
            results.append(outcomes[index])
            index += 1
            continue
        rise, fall = item
        closes = [r["cap"] for r in plan.records[rise:fall + 40] if r["cap"]["close"]]
        if not closes:
            raise top_vectors.VectorError(f"bare read gate at clock {rise} gives no record")
        reason = closes[0]["reason"]
        expected.missed(plan.zone_index, reason)
        results.append({"bare": rise, "reason": reason})
    return results, expected


def refused_sends(plan):
    """Results that the servo unit's model sends for the gates raised during a write sector."""
    sends = []
    for rise, fall in plan.refused_servo:
        unit = srv_model.Unit(plan.cfg["lanes"])
        fmt, step = frontend.servo_set(plan.zone, plan.glb)
        sync = [0] * frontend.GATE_SYNC
        for t in range(rise - frontend.GATE_SYNC - 2, fall + RESULT_CLOCKS):
            inputs = {"rst_n": 1, "gate": sync[-1], "gate_next": sync[0], "acq_idle": 1,
                      "wr_idle": 0, "set_valid": 1, "fmt": fmt, "step": step, "res_busy": 0}
            out = unit.step(t, inputs, None)
            if out["send"]:
                sends.append((t, out["result"]))
            sync = [int(rise <= t < fall)] + sync[:-1]
    return sends


def servo_results(plan):
    """Every result that the model sends, as (clock, result), and the wedges it took."""
    sends = sorted(list(plan.model.srv_events) + refused_sends(plan), key=lambda send: send[0])
    return sends, [(t, w.final) for t, w in plan.model.srv.wedges]


def presented(plan, sends):
    """The sent results that reach srv_valid, each with its SRV_COUNT, and those lost.

    A reset within LOST_CLOCKS after a send loses the result in the crossing, a
    host reset clears SRV_COUNT, and a reset in between the two bounds is refused
    as a plan whose outcome the rules leave open.
    """
    kept, lost = [], []
    resets = sorted((clock, domain) for clock, domain, _, _, _ in plan.resets)
    for clock, res in sends:
        gaps = [reset - clock for reset, _ in resets if reset >= clock]
        if gaps and gaps[0] <= LOST_CLOCKS:
            lost.append((clock, res))
            continue
        if gaps and gaps[0] < LEFT_CLOCKS:
            raise top_vectors.VectorError(f"reset {gaps[0]} clocks after the send in clock "
                                          f"{clock} may or may not lose the result")
        count = 1 + sum(1 for kept_clock, _, _ in kept
                        if not any(kept_clock < reset < clock
                                   for reset, domain in resets if domain == "host"))
        kept.append((clock, res, count))
    return kept, lost


def result_line(clock, res):
    return f"{clock} {srv_model.pack_result(res):x}"


def check_script(res, count):
    """Register reads of one presented result, and the clear of its interrupt bits."""
    lines = [f"R {address:03x} {value:08x} ffffffff"
             for address, value in regmap.srv_result_words(res).items()]
    lines.append(f"R {regmap.SRV_COUNT:03x} {count & 0xFFFFFFFF:08x} ffffffff")
    bits = regmap.srv_int_bits(res)
    mask = regmap.INT_SRV_RESULT | regmap.INT_SRV_ERROR
    lines.append(f"R {regmap.INT_STATUS:03x} {bits:08x} {mask:08x}")
    lines.append(f"W {regmap.INT_STATUS:03x} {mask:08x}")
    lines.append(f"R {regmap.INT_STATUS:03x} 00000000 {mask:08x}")
    return "\n".join(lines) + "\n"


def write_servo_scenario(out, plan, name, fmt, steps):
    """Run a plan with wedges in the model and write its scenario folder for one build."""
    lanes = plan.cfg["lanes"]
    build = "large" if lanes == 8 else "small"
    folder = out / name
    folder.mkdir(parents=True, exist_ok=True)
    plan.run()
    outcomes, expected = read_outcomes(plan)
    for index, outcome in enumerate(outcomes):
        print(f"srv_top: {name} {build}: read {index}: {outcome}", flush=True)
    sends, wedges = servo_results(plan)
    for clock, res in sends:
        print(f"srv_top: {name} {build}: servo result sent in clock {clock}: {res}", flush=True)
    kept, lost = presented(plan, sends)
    plan.lost = lost
    for clock, _ in lost:
        print(f"srv_top: {name} {build}: servo result of clock {clock} lost in the crossing",
              flush=True)
    sends = [(clock, res) for clock, res, _ in kept]

    # Plays, gates, commits and register checks
    lines = []
    for index, read in enumerate(plan.reads):
        wave_name = f"wave_{build}_{index}.hex"
        waveform.write_hex(folder / wave_name, read.wave)
        lines.append(f"P {read.play_clock} {wave_name} {read.wave.size} {read.phase_offset}")
        lines.append(f"G {read.gate_rise} {read.gate_fall}")
    for index, wedge in enumerate(plan.wedges):
        wave_name = f"servo_{build}_{index}.hex"
        waveform.write_hex(folder / wave_name, wedge.wave)
        lines.append(f"P {wedge.play_clock} {wave_name} {wedge.wave.size} {wedge.phase_offset}")
        lines.append(f"V {wedge.gate_rise} {wedge.gate_fall}")
    for rise, fall in plan.bare_reads:
        lines.append(f"G {rise} {fall}")
    for rise, fall in plan.bare_servo + plan.refused_servo:
        lines.append(f"V {rise} {fall}")
    for index, (rise, fall, host_words, bits, codes) in enumerate(plan.writes):
        words_name = f"words_{build}_{index}.hex"
        codes_name = f"written_{build}_{index}.txt"
        (folder / words_name).write_text("".join(f"{int(w):08x}\n" for w in host_words))
        (folder / codes_name).write_text("".join(f"{int(b)} {int(c):x}\n"
                                                 for b, c in zip(bits, codes)))
        lines.append(f"S {rise} {fall} {words_name} {codes_name} {bits.size}")
    mask = regmap.STATUS_VALID | regmap.STATUS_BUSY | 0x1F | (0xF << 12)
    busy = {start: (old_index, old_epoch) for start, old_index, old_epoch in plan.busy_reads}
    for index, (start, end, zone, glb, zone_index, epoch) in enumerate(plan.commits):
        script = f"commit_{build}_{index}.txt"
        status = regmap.STATUS_VALID | zone_index | (epoch << 12)
        if start in busy:
            # The old set stays active and the commit busy while the wedge runs
            old_index, old_epoch = busy[start]
            old = regmap.STATUS_VALID | regmap.STATUS_BUSY | old_index | (old_epoch << 12)
            (folder / script).write_text(
                f"W {regmap.ZONE_SEL:03x} {zone_index:08x}\n"
                f"R {regmap.ZONE_STATUS:03x} {old:08x} {mask:08x}\n")
        else:
            (folder / script).write_text(
                f"W {regmap.ZONE_SEL:03x} {zone_index:08x}\n"
                f"P {regmap.ZONE_STATUS:03x} {status:08x} {mask:08x} {regmap.POLL_LIMIT}\n")
        lines.append(f"A {start} {end} {script}")
    for index, (start, end, zone_index, epoch) in enumerate(plan.commit_polls):
        script = f"commit_poll_{build}_{index}.txt"
        status = regmap.STATUS_VALID | zone_index | (epoch << 12)
        (folder / script).write_text(
            f"P {regmap.ZONE_STATUS:03x} {status:08x} {mask:08x} {regmap.POLL_LIMIT}\n")
        lines.append(f"A {start} {end} {script}")
    for index, (start, end, script_lines) in enumerate(plan.scripts):
        script = f"script_{build}_{index}.txt"
        (folder / script).write_text("\n".join(script_lines) + "\n")
        lines.append(f"A {start} {end} {script}")
    for clock, domain, hold, quiet_end, _ in plan.resets:
        lines.append(f"X {clock} {domain} {hold} {quiet_end}")
    for index, (clock, res, count) in enumerate(kept):
        script = f"servo_check_{build}_{index}.txt"
        (folder / script).write_text(check_script(res, count))
        lines.append(f"B {clock + CHECK_DELAY} {clock + CHECK_DELAY + CHECK_CLOCKS} {script}")
    if plan.pes_rising:
        lines.append("M 1")
    (folder / f"plan_{build}.txt").write_text("\n".join(lines) + "\n")
    (folder / f"servo_{build}.txt").write_text(
        "".join(result_line(clock, res) + "\n" for clock, res in sends))

    top_vectors.write_loop(folder / f"loop_{build}.txt", plan.records)
    expected.write(folder / f"records_{build}.txt")
    top_vectors.write_zone(folder / f"zone_{build}.txt", plan.zone, plan.glb)

    # Servo format and steps, every entry, then the first commit
    script = regmap.srv_program(fmt, steps)
    for zone_index, zone in plan.extra_entries:
        base = regmap.ZONE_BASE + regmap.ZONE_STRIDE * zone_index
        for w, word in enumerate(regmap.zone_words(zone)):
            script.append(f"W {base + 4 * w:03x} {word:08x}")
    script += regmap.commit_zone(plan.zone_index, plan.zone, plan.glb, lanes)
    (folder / f"apb_{build}.txt").write_text("\n".join(script) + "\n")
    first = plan.reads[0] if plan.reads else plan.wedges[0]
    with open(folder / f"meta_{build}.txt", "w") as handle:
        handle.write(f"{first.wave.size} {first.phase_offset} {plan.clocks} {first.gate_rise} "
                     f"{first.gate_rise + 1} 400000 1 {first.gate_rise}\n")
    return outcomes, sends, wedges
