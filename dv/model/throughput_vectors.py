#!/usr/bin/env python3
"""Multi-sector throughput scenarios for both builds."""

import argparse
import concurrent.futures
import pathlib
import sys
import time

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1]))
from model import code, det_model, eq_model, fe_model, frontend, ldpc_model  # noqa: E402
from model import records, regmap, schedule, top_vectors, waveform  # noqa: E402

SEED = 6400
ZONE_INDEX = 5
PW50 = 2.5
SNR_DB = 30.0
START_BIT = 16
PHASE_OFFSET = waveform.OVERSAMPLE * START_BIT
# Random bits before each preamble and after each postamble
LEAD_BITS = 128
TAIL_BITS = 1024
# The gate must stay high through clock P+10, where P is the last postamble clock
GATE_HOLD_CLOCKS = 11
MODEL_LEAD = frontend.LEAD_CLOCKS
DIGEST_MASK = 0xFFFFFFFF

ITER_LOCAL = 4

# The hard sector has a stretch of its data field written with other bits, which
# the loops see as ordinary data. The lengths are tried in turn until the model
# needs exactly HARD_GLOBAL global iterations on the captured sector.
HARD_GLOBAL = 6
HARD_BURST_START = 9000
HARD_BURSTS = {
    "large": (800, 790, 810, 780, 820, 770, 830),
    "small": (749, 763, 778, 776, 779, 774, 781, 773, 783),
}
HARD_LEAD = 2
# Hard sectors that need four or five global iterations
FEWER_BURSTS = {4: (760, 750, 765, 755, 745), 5: (775, 773, 771, 769, 767, 781)}

# Host clocks of the runs: the testbench's default in the CI, and those of make throughput
CI_HOST_MHZ = 180
FULL_HOST_MHZ = (450, 125)
# Detector pass and decoder run lengths measured by det_small, det and ldpc, with which the
# schedule model's outcome must be the same as at the budgets
MEASURED_PASS = {"large": 2441, "small": 4737}
MEASURED_RUN = (299, 590)

# Sectors that exhaust their iterations carry a stretch the decoder never corrects
EXHAUST_BURST = 3000
EXHAUST_GLOBAL = 8

# Record checks of the testbench's own monitor
MODE_EXACT = 0
MODE_RECLAIM = 1
MODE_ANY = 2
MODE_NO_DATA = 3
EASY_WAVES = 4
# Clocks after the last gate in which every record must have left
DRAIN_CLOCKS = {"stream": 40000, "hard": 400000, "exhaust": 600000, "backpressure": 400000,
                "hard4": 400000, "hard5": 400000}
# Sink released this many clocks after the last stalled gate, then a gap before the next
RELEASE_GAP_CLOCKS = 20000
SHORT_GATE_CLOCKS = 24

# Sector counts of the full and the shortened cases
SIZES = {
    "full": {"stream": 16, "hard": {"large": 56, "small": 30}, "exhaust": 8,
             "backpressure": 20, "hard4": 16, "hard5": 16},
    "short": {"stream": 6, "hard": {"large": 12, "small": 10}, "exhaust": 6,
              "backpressure": 20, "hard4": 10, "hard5": 10},
}
CASES = ("stream", "hard", "exhaust", "backpressure")
# Hard sectors of four and five global iterations, run in the small build only
SMALL_CASES = ("hard4", "hard5")
# Cases built at the same time, each in a process of its own of over a gigabyte
CASE_JOBS = 1

BUILDS = (("large", eq_model.LARGE), ("small", eq_model.SMALL))

# Counters of the interface chapter's register map and the record queue depth
RECORD_COUNT = 0x02C
ERROR_COUNT = 0x030
OVERRUN_COUNT = 0x034
RECORDS_OUTSTANDING = 16


def log(text):
    print(f"throughput_vectors: {text}", flush=True)


def digest(words):
    """Digest of a record's data words, as the testbench forms it."""
    value = 0
    for w in np.asarray(words, dtype=np.uint64).tolist():
        value = (value * 31 + int(w)) & DIGEST_MASK
    return value


def zone_for(lanes, iter_local, iter_global):
    zone = top_vectors.default_zone(lanes)
    zone["iter_local"] = iter_local
    zone["iter_global"] = iter_global
    return zone


class Sector:
    """One sector waveform: random lead, the sector, then a random tail."""

    def __init__(self, rng, zone, glb, burst=None, name="easy"):
        self.words = code.random_host_words(rng)
        self.bits = code.sector_bits(self.words, zone, glb).copy()
        data_start = zone["preamble_len"] + 2 * glb["sm_len"] + zone["gap_len"]
        if burst is not None:
            # Rewrite a stretch of the data field with other random bits
            first, count = burst
            stretch = slice(data_start + first, data_start + first + count)
            self.bits[stretch] = rng.integers(0, 2, count)
        self.burst = burst
        self.name = name
        lead = rng.integers(0, 2, START_BIT + LEAD_BITS)
        tail = rng.integers(0, 2, TAIL_BITS)
        self.stream = np.concatenate([lead, self.bits, tail])
        self.wave = waveform.make(self.stream, PW50, SNR_DB, gain_ref=zone["gain_init"],
                                  seed=int(rng.integers(1 << 30)))


class Plan:
    """Sectors in medium order, each played from its own waveform, with the read gates."""

    def __init__(self, cfg, zone, glb):
        self.cfg = cfg
        self.lanes = cfg["lanes"]
        self.zone = zone
        self.glb = glb
        self.pool = []
        self.sectors = []
        self.clock = 0

    def waveform(self, sector):
        self.pool.append(sector)
        return len(self.pool) - 1

    def add(self, pool_index, gate_clocks=None, space_clocks=0):
        """Start a waveform in the next free clock; the gate covers its sector."""
        lanes = self.lanes
        size = self.pool[pool_index].bits.size
        start = self.clock + space_clocks
        rise = start + 1 + LEAD_BITS // lanes
        last = rise + (size - 1) // lanes
        if gate_clocks is None:
            fall = last + GATE_HOLD_CLOCKS
            self.clock = fall
        else:
            fall = rise + gate_clocks
            self.clock = fall + GATE_HOLD_CLOCKS
        self.sectors.append({"pool": pool_index, "start": start, "rise": rise, "fall": fall,
                             "last": last, "seq": -1})
        return len(self.sectors) - 1

    def finish(self, extra_clocks=32):
        self.clocks = self.clock + extra_clocks
        self.gate = np.zeros(self.clocks, dtype=np.int64)
        self.starts = {}
        for sector in self.sectors:
            self.gate[sector["rise"]:sector["fall"]] = 1
            self.starts[sector["start"]] = sector["pool"]

    def run_front_end(self, stop_after=None):
        """Closed-loop model over the schedule; collects each gate's capture."""
        model = frontend.ReadFrontEnd(self.cfg, self.zone, self.glb, self.pool[0].wave,
                                      PHASE_OFFSET)
        for sector in self.sectors:
            sector.update({"opens": 0, "firsts": 0, "lasts": 0, "close": None,
                           "sm2_framed": 0, "beats": []})
        index = -1
        started = time.time()
        clocks = self.clocks
        if stop_after is not None:
            clocks = self.sectors[stop_after]["fall"] + 32
        for t in range(-MODEL_LEAD, clocks):
            gate = int(self.gate[t]) if t >= 0 else 0
            play = t in self.starts
            if play:
                # Swap in the next waveform, which the block samples from the next clock
                model.front_end = fe_model.FrontEnd(self.pool[self.starts[t]].wave, self.lanes,
                                                    PHASE_OFFSET)
            record = model.step(gate, start_play=play, set_load=(t == -MODEL_LEAD))
            if t < 0:
                continue
            cap = record["cap"]
            if cap["open"]:
                index += 1
                self.sectors[index]["opens"] += 1
            if index < 0:
                continue
            sector = self.sectors[index]
            if cap["first"]:
                sector["firsts"] += 1
                sector["first_clock"] = t
                sector["sm2_framed"] = cap["sm2_framed"]
            if cap["beat"]:
                sector["beats"].append(list(cap["cap_sample"]))
            if cap["last"]:
                sector["lasts"] += 1
            if cap["close"]:
                sector["close"] = cap["reason"]
            if t % 50000 == 0 and t > 0:
                log(f"  front end at clock {t} of {clocks}, {time.time() - started:.0f} s")
        beats_full = (code.CODE_BITS + code.POST_BITS) // self.lanes
        for i, sector in enumerate(self.sectors[:index + 1]):
            if sector["opens"] != 1:
                sys.exit(f"throughput_vectors: gate {i} opened {sector['opens']} times")
            sector["captured"] = (sector["firsts"] == 1 and sector["lasts"] == 1
                                  and len(sector["beats"]) == beats_full
                                  and sector["close"] is None)
        return model


def split_beats(beats):
    raw = np.asarray(beats, dtype=np.int64).reshape(-1)
    erasures = ((raw >> 7) & 1).astype(bool)
    samples = raw & 0x7F
    samples = np.where(samples >= 64, samples - 128, samples)
    return samples, erasures


def iterate(sector, zone, glb, engines, bound=None):
    """Detector passes and decoder runs as backend.run_sector, keeping every iteration.

    Returns one entry per completed global iteration with the decisions' words,
    CRC check and digest, the local iterations and the convergence flag.
    """
    samples, erasures = split_beats(sector["beats"])
    target = (zone["g0"], zone["g1"], zone["g2"])
    sm_tail = glb["sm2"] & 0xF
    limit = max(int(zone["iter_global"]), 1) if bound is None else bound
    prior = None
    history = []
    for g in range(limit):
        chn = det_model.det_pass(samples, erasures, prior, target, sm_tail, g, engines)
        result = ldpc_model.decode(chn.reshape(code.BLOCK_COLS, code.CIRC), zone["iter_local"],
                                   zone["ldpc_offset"])
        info = result["decisions"].reshape(-1).astype(np.uint8)
        words, crc_ok = code.recover_words(info)
        history.append({"global_iters": g + 1, "local_iters": int(result["local_iters"]),
                        "converged": bool(result["converged"]), "crc_ok": bool(crc_ok),
                        "words": words, "digest": digest(words), "info": info})
        prior = result["ext"].reshape(-1)
        if result["converged"]:
            break
    return history


class Case:
    """One scenario of one build: plan, expected records and the monitor's checks."""

    def __init__(self, name, build, cfg, iter_global):
        self.name = name
        self.build = build
        self.cfg = cfg
        self.lanes = cfg["lanes"]
        self.engines = 16 if self.lanes == 8 else 8
        self.zone = zone_for(self.lanes, ITER_LOCAL, iter_global)
        self.glb = top_vectors.default_glb()
        self.plan = Plan(cfg, self.zone, self.glb)
        self.expect = records.Scenario()
        self.checks = []
        self.stall_until = -1
        self.end_script = []
        self.figures = {}

    def easy_pool(self, rng):
        return [self.plan.waveform(Sector(rng, self.zone, self.glb)) for _ in range(EASY_WAVES)]

    def decoded(self, sector, mode=MODE_EXACT, history=None):
        """Expect a record of the sector's decisions after its last global iteration."""
        if history is None:
            history = iterate(sector, self.zone, self.glb, self.engines)
        last = history[-1]
        result = {"info": last["info"], "converged": last["converged"],
                  "global_iters": last["global_iters"], "local_iters": last["local_iters"]}
        words = self.plan.pool[sector["pool"]].words
        if mode == MODE_EXACT:
            rec = self.expect.captured(ZONE_INDEX, words, result,
                                       sm2_framed=bool(sector["sm2_framed"]))
        else:
            unknown = ("has_data", "crc_ok", "converged", "partial", "reason", "global_iters",
                       "local_iters", "error", "sm2_framed")
            rec = self.expect.missed(ZONE_INDEX, records.END_OK, unknown=unknown,
                                     check_data=False)
        sector["seq"] = rec.seq
        self.checks.append((rec.seq, mode, history))
        return history

    def no_data(self, sector, reason):
        rec = self.expect.missed(ZONE_INDEX, reason, sm2_framed=bool(sector["sm2_framed"]))
        sector["seq"] = rec.seq
        self.checks.append((rec.seq, MODE_NO_DATA, []))

    def write(self, out):
        build = self.build
        plan = self.plan
        folder = out / self.name
        folder.mkdir(parents=True, exist_ok=True)
        names = []
        for k, sector in enumerate(plan.pool):
            name = f"wave_{build}_{k}.hex"
            waveform.write_hex(folder / name, sector.wave)
            names.append((name, sector.wave.size))
        with open(folder / f"meta_{build}.txt", "w") as handle:
            handle.write(f"{len(names)} {plan.clocks} {len(plan.sectors)} "
                         f"{DRAIN_CLOCKS[self.name]} {self.stall_until} {PHASE_OFFSET}\n")
            for name, size in names:
                handle.write(f"{name} {size}\n")
        with open(folder / f"schedule_{build}.txt", "w") as handle:
            for s in plan.sectors:
                handle.write(f"{s['start']} {s['pool']} {s['rise']} {s['fall']} {s['last']} "
                             f"{s['seq']}\n")
        self.expect.write(folder / f"records_{build}.txt")
        with open(folder / f"checks_{build}.txt", "w") as handle:
            for seq, mode, history in self.checks:
                handle.write(f"C {seq} {mode} {len(history)}\n")
                for h in history:
                    handle.write(f"{h['global_iters']} {h['local_iters']} {int(h['converged'])} "
                                 f"{int(h['crc_ok'])} {h['digest']:08x}\n")
        with open(folder / f"apb_{build}.txt", "w") as handle:
            for line in regmap.commit_zone(ZONE_INDEX, self.zone, self.glb, self.lanes):
                handle.write(line + "\n")
        with open(folder / f"end_{build}.txt", "w") as handle:
            for line in self.end_script:
                handle.write(line + "\n")
        log(f"{self.name} {build}: {len(plan.sectors)} gates, {len(self.expect.records)} records, "
            f"{plan.clocks} clocks, pool of {len(plan.pool)} waveforms")


def check_captured(case, indices):
    for i in indices:
        sector = case.plan.sectors[i]
        if not sector.get("captured"):
            sys.exit(f"throughput_vectors: {case.name} {case.build}: sector {i} was not "
                     f"captured by the model (close reason {sector['close']})")


def end_counts(case, overruns):
    """Register checks after the drain: overruns, records and errors sent."""
    count = len(case.expect.records)
    errors = sum(1 for r in case.expect.records
                 if not (r.has_data and r.crc_ok and r.converged) and "error" not in r.unknown)
    case.end_script.append(f"R {OVERRUN_COUNT:03x} {overruns:08x} ffffffff")
    case.end_script.append(f"R {RECORD_COUNT:03x} {count:08x} ffffffff")
    if not any(r.unknown for r in case.expect.records):
        case.end_script.append(f"R {ERROR_COUNT:03x} {errors:08x} ffffffff")


def build_stream(build, cfg, size):
    case = Case("stream", build, cfg, HARD_GLOBAL)
    rng = np.random.default_rng(SEED)
    pool = case.easy_pool(rng)
    for i in range(size):
        case.plan.add(pool[i % EASY_WAVES])
    case.plan.finish()
    case.plan.run_front_end()
    check_captured(case, range(size))
    for sector in case.plan.sectors:
        case.decoded(sector)
    end_counts(case, 0)
    return case


def replay_schedule(case, histories, host_mhz, measured=False):
    """Outcome of each sector in the schedule model, at the budgets or the measured lengths."""
    firsts = [sector["first_clock"] for sector in case.plan.sectors]
    capture = (code.CODE_BITS + code.POST_BITS) // case.lanes
    locals_ = [[h["local_iters"] for h in history] for history in histories]
    timing = {}
    if measured:
        timing = {"det_pass": MEASURED_PASS[case.build], "run_base": MEASURED_RUN[0],
                  "run_iter": MEASURED_RUN[1]}
    replay = schedule.Listed(case.build, firsts, capture, locals_, host_mhz, **timing).replay()
    return [sector.outcome for sector in replay.sectors]


def predict(case, histories, host_mhz):
    """Neighbours kept or lost, the same at the budgets and at the measured lengths."""
    outcomes = replay_schedule(case, histories, host_mhz)
    if replay_schedule(case, histories, host_mhz, measured=True) != outcomes:
        sys.exit(f"throughput_vectors: {case.name} {case.build}: the schedule model's outcome "
                 f"at {host_mhz} MHz changes between the budgets and the measured lengths")
    if any(outcome not in ("ok", "no slot") for outcome in outcomes):
        sys.exit(f"throughput_vectors: {case.name} {case.build}: the schedule model reclaims a "
                 f"sector: {outcomes}")
    lost = [i for i, outcome in enumerate(outcomes) if outcome == "no slot"]
    log(f"{case.name} {case.build}: schedule model at a {host_mhz} MHz host clock: "
        f"{len(outcomes) - len(lost)} kept, lost " + (", ".join(map(str, lost)) or "none"))
    # The large build must keep every neighbour, whatever the model says
    if case.build == "large" and lost:
        sys.exit(f"throughput_vectors: {case.name} large: the schedule model drops a neighbour")
    return lost


def build_hard(build, cfg, size, name="hard", needed=HARD_GLOBAL, full=False):
    """The hard sector among one-pass neighbours, with the first burst that needs exactly
    the given global iterations in the model."""
    bursts = HARD_BURSTS[build] if needed == HARD_GLOBAL else FEWER_BURSTS[needed]
    easy = None
    for burst in bursts:
        case = Case(name, build, cfg, HARD_GLOBAL)

        # Render the easy sectors once, because every burst tried plays the same ones
        if easy is None:
            rng = np.random.default_rng(SEED)
            easy = [Sector(rng, case.zone, case.glb) for _ in range(EASY_WAVES)]
        pool = [case.plan.waveform(sector) for sector in easy]
        hard = case.plan.waveform(Sector(np.random.default_rng(SEED + burst), case.zone,
                                         case.glb, burst=(HARD_BURST_START, burst),
                                         name="hard"))
        for i in range(size):
            if i == HARD_LEAD:
                case.plan.add(hard)
            else:
                case.plan.add(pool[i % EASY_WAVES])
        case.plan.finish()
        case.plan.run_front_end()
        check_captured(case, range(size))
        hard_history = iterate(case.plan.sectors[HARD_LEAD], case.zone, case.glb, case.engines,
                               bound=needed + 2)
        steps = [(h["local_iters"], int(h["converged"])) for h in hard_history]
        log(f"{name} {build}: burst of {burst} bits needs {len(hard_history)} global "
            f"iterations (local, converged) {steps}")
        if len(hard_history) == needed and hard_history[-1]["converged"]:
            break
    else:
        sys.exit(f"throughput_vectors: no burst gives {needed} global iterations in {build}")
    histories = [hard_history if i == HARD_LEAD else
                 iterate(sector, case.zone, case.glb, case.engines)
                 for i, sector in enumerate(case.plan.sectors)]

    # The schedule model decides which neighbours end without a result entry. The CI form
    # expects exactly that. The full form runs at two host clocks, so in the small build it
    # accepts any legal end from the hard sector on and make throughput compares the ends
    # with the model.
    measured = full and build == "small"
    if full:
        for host_mhz in FULL_HOST_MHZ:
            lost = predict(case, histories, host_mhz)
            case.figures[f"lost_{host_mhz}"] = len(lost)
            case.figures[f"lost_mask_{host_mhz}"] = sum(1 << i for i in lost)
        lost = []
    else:
        lost = predict(case, histories, CI_HOST_MHZ)
        case.figures[f"lost_{CI_HOST_MHZ}"] = len(lost)
        case.figures[f"lost_mask_{CI_HOST_MHZ}"] = sum(1 << i for i in lost)
    for i, (sector, history) in enumerate(zip(case.plan.sectors, histories)):
        if i in lost:
            case.no_data(sector, records.END_NO_SLOT)
        else:
            mode = MODE_ANY if measured and i >= HARD_LEAD else MODE_EXACT
            case.decoded(sector, mode, history)
    case.figures["hard_seq"] = case.plan.sectors[HARD_LEAD]["seq"]
    case.figures["burst"] = burst
    case.figures["needed"] = needed
    if not measured:
        end_counts(case, 0)
    return case


def build_hard_four(build, cfg, size, full=False):
    return build_hard(build, cfg, size, "hard4", 4, full)


def build_hard_five(build, cfg, size, full=False):
    return build_hard(build, cfg, size, "hard5", 5, full)


def build_exhaust(build, cfg, size):
    case = Case("exhaust", build, cfg, EXHAUST_GLOBAL)
    rng = np.random.default_rng(SEED + 1)
    pool = [case.plan.waveform(Sector(rng, case.zone, case.glb,
                                      burst=(HARD_BURST_START, EXHAUST_BURST), name="exhaust"))
            for _ in range(EASY_WAVES)]
    for i in range(size):
        case.plan.add(pool[i % EASY_WAVES])
    case.plan.finish()
    case.plan.run_front_end()
    check_captured(case, range(size))

    # Every sector but the last ones that fill the slots is reclaimed
    slots = 4 if build == "large" else 3
    for i, sector in enumerate(case.plan.sectors):
        mode = MODE_RECLAIM if i < size - slots else MODE_EXACT
        history = case.decoded(sector, mode)
        if any(h["converged"] for h in history):
            sys.exit(f"throughput_vectors: exhaust {build}: sector {i} converges in the model")
    end_counts(case, 0)
    return case


def build_backpressure(build, cfg, size):
    case = Case("backpressure", build, cfg, HARD_GLOBAL)
    rng = np.random.default_rng(SEED + 2)
    pool = case.easy_pool(rng)
    for i in range(size):
        case.plan.add(pool[i % EASY_WAVES])
    case.stall_until = case.plan.clock
    case.plan.add(pool[0], space_clocks=RELEASE_GAP_CLOCKS)
    case.plan.add(pool[1], gate_clocks=SHORT_GATE_CLOCKS)
    case.plan.add(pool[2])
    case.plan.finish()
    case.plan.run_front_end()

    # Entries run out first, then the record queue
    entries = 12 if build == "large" else 6
    overruns = 0
    for i, sector in enumerate(case.plan.sectors):
        if i < size and case.expect.seq >= RECORDS_OUTSTANDING:
            overruns += 1
            continue
        if i == size + 1:
            if sector["captured"] or sector["close"] is None:
                sys.exit(f"throughput_vectors: backpressure {build}: the short gate captured")
            case.no_data(sector, sector["close"])
            log(f"backpressure {build}: short gate closes with reason {sector['close']}")
            continue
        if not sector["captured"]:
            sys.exit(f"throughput_vectors: backpressure {build}: gate {i} was not captured")
        if i < size and case.expect.seq >= entries:
            case.no_data(sector, records.END_NO_SLOT)
        else:
            case.decoded(sector)
    end_counts(case, overruns)
    return case


BUILDERS = {"stream": build_stream, "hard": build_hard, "exhaust": build_exhaust,
            "backpressure": build_backpressure, "hard4": build_hard_four,
            "hard5": build_hard_five}


def build_case(job):
    """Build and write one case."""
    out, name, build, cfg, size, full = job
    log(f"{name} {build}: {size} sectors")
    started = time.time()
    if name.startswith("hard"):
        case = BUILDERS[name](build, cfg, size, full=full)
    else:
        case = BUILDERS[name](build, cfg, size)
    case.write(out)
    with open(out / name / f"figures_{build}.txt", "w") as handle:
        for key, value in case.figures.items():
            handle.write(f"{key} {value}\n")
    log(f"{name} {build}: done in {time.time() - started:.0f} s")
    return name


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("out")
    parser.add_argument("--full", action="store_true", help="full-length cases")
    parser.add_argument("--builds", nargs="*", default=None)
    parser.add_argument("--cases", nargs="*", default=None)
    parser.add_argument("--jobs", type=int, default=CASE_JOBS,
                        help="cases built at the same time")
    args = parser.parse_args()
    out = pathlib.Path(args.out).resolve()
    out.mkdir(parents=True, exist_ok=True)

    # A test named *_small prepares the small build only, any other the large one
    builds = args.builds
    if builds is None:
        builds = ["small"] if out.parent.name.endswith("_small") else ["large"]
    sizes = SIZES["full" if args.full else "short"]
    for build, cfg in BUILDS:
        if build not in builds:
            continue
        # The test throughput_iter_small runs the hard sectors of four and five global
        # iterations, and the full form of the small build adds them to the other cases
        cases = args.cases
        if cases is None and out.parent.name.startswith("throughput_iter"):
            cases = list(SMALL_CASES)
        elif cases is None:
            cases = list(CASES) + (list(SMALL_CASES) if args.full and build == "small" else [])
        jobs = []
        for name in cases:
            size = sizes[name]
            if isinstance(size, dict):
                size = size[build]
            jobs.append((out, name, build, cfg, size, args.full))

        # Build the cases one after another in this process, or side by side when asked. The
        # runner's time-out ends only this process, so the tests keep the default of one.
        if args.jobs <= 1:
            names = [build_case(job) for job in jobs]
        else:
            with concurrent.futures.ProcessPoolExecutor(max_workers=args.jobs) as pool:
                names = list(pool.map(build_case, jobs))

        # Keep the cases that an earlier run with other --cases listed
        listing = out / f"scenarios_{build}.txt"
        if args.cases is not None and listing.exists():
            names = [n for n in listing.read_text().split() if n not in names] + names
        listing.write_text("\n".join(names) + "\n")
    log(f"wrote {out}")


if __name__ == "__main__":
    main()
