"""Step files of the corner-case testbench."""

import pathlib
import sys

import numpy as np

from . import code, records, regmap, waveform, write_model

PW50 = 2.5
SNR_DB = 30.0
START_BIT = 16
LEAD_CLOCKS = 48
TAIL_CLOCKS = 64
GATE_HOLD_CLOCKS = 16
SETTLE_CLOCKS = 16


def decoded(seq, zone_id, host_words):
    """Record of a sector captured and decoded; the iteration counts are not checked."""
    return records.Record(seq=seq, zone_id=zone_id, reason=records.END_OK, has_data=True,
                          crc_ok=True, converged=True, words=np.asarray(host_words),
                          unknown=("global_iters", "local_iters"))


def no_zone(seq):
    """Record of a read gate refused for want of a valid zone set."""
    return records.no_data(seq, 0, records.END_NO_ZONE, unknown=("zone_id",))


def register_lines(checks):
    """Register-script lines from (op, addr, value, mask[, limit]) tuples."""
    lines = []
    for check in checks:
        op, addr, value = check[:3]
        if op == "W":
            lines.append(f"W {addr:03x} {value:08x}")
        elif op == "R":
            lines.append(f"R {addr:03x} {value:08x} {check[3]:08x}")
        else:
            lines.append(f"P {addr:03x} {value:08x} {check[3]:08x} {check[4]}")
    return lines


def write_globals(glb):
    """Register writes of CTRL, SM1, SM2 and SM_LEN."""
    ctrl = regmap.field(glb["eq_freeze"], 1, 0) | regmap.field(glb["loop_freeze"], 1, 1) \
        | regmap.field(glb["ta_enable"], 1, 2)
    return [("W", regmap.CTRL, ctrl), ("W", regmap.SM1, glb["sm1"]),
            ("W", regmap.SM2, glb["sm2"]), ("W", regmap.SM_LEN, glb["sm_len"])]


def write_entry(zone_index, zone):
    base = regmap.ZONE_BASE + regmap.ZONE_STRIDE * zone_index
    return [("W", base + 4 * w, word) for w, word in enumerate(regmap.zone_words(zone))]


def zone_status(zone_index, epoch, valid=True, busy=False):
    """ZONE_STATUS value and mask for a zone, a validity, busy and an epoch."""
    value = zone_index | (int(valid) << 8) | (int(busy) << 9) | ((epoch & 0xF) << 12)
    return value, 0xF31F


def poll_zone(zone_index, epoch):
    value, mask = zone_status(zone_index, epoch)
    return [("P", regmap.ZONE_STATUS, value, mask, regmap.POLL_LIMIT)]


class Plan:
    """Steps, register scripts, write sectors, read waveforms and records of one build."""

    def __init__(self, out, build, lanes, seed):
        self.out = out
        self.build = build
        self.lanes = lanes
        self.rng = np.random.default_rng(seed + lanes)
        self.seed = seed
        self.steps = []
        self.source = []
        self.waves = []
        self.wave_data = []
        self.scripts = 0

    def step(self, *words):
        self.steps.append(" ".join(str(w) for w in words))

    def script(self, checks, name=None):
        """Write a register script and return its name."""
        if name is None:
            name = f"s{self.scripts}"
            self.scripts += 1
        lines = register_lines(checks)
        (self.out / f"apb_{self.build}_{name}.txt").write_text("\n".join(lines) + "\n")
        return name

    def apb(self, checks):
        self.step("apb", self.script(checks))

    def records(self, name, expected):
        records.write_records(self.out / f"records_{self.build}_{name}.txt", expected)
        self.step("records", name)

    def sector(self, words, zone, glb, underrun_at=None, stall_at=-1, stall_len=0):
        """Queue a write sector on the source and return its index and modelled bits.

        underrun_at is the first host word that the write port finds missing, and the
        source holds TVALID low for stall_len clocks before word stall_at.
        """
        index = len(self.source)
        if underrun_at is not None:
            bits, codes = write_model.underrun_sector(words, zone, glb, underrun_at)
        else:
            bits, codes = write_model.sector(words, zone, glb)
        stem = f"{self.build}_{index}"
        (self.out / f"bits_{stem}.bin").write_text("".join(f"{int(b)}\n" for b in bits))
        (self.out / f"codes_{stem}.hex").write_text("".join(f"{int(c):x}\n" for c in codes))
        self.source.append((records.WriteSector(words=words, stall_at=stall_at,
                                                stall_len=stall_len), bits.size))
        return index, bits

    def wave(self, bits, zone, words, freq_ppm=0.0):
        """Read-back waveform of a modelled sector behind a lead-in; returns its index."""
        index = len(self.waves)
        lanes = self.lanes
        lead = self.rng.integers(0, 2, START_BIT + lanes * LEAD_CLOCKS)
        tail = self.rng.integers(0, 2, lanes * TAIL_CLOCKS)
        stream = np.concatenate([lead, bits, tail])
        wave = waveform.make(stream, PW50, SNR_DB, gain_ref=zone["gain_init"], freq_ppm=freq_ppm,
                             seed=self.seed + 10 * index + lanes)
        waveform.write_hex(self.out / f"wave_{self.build}_{index}.hex", wave)
        self.wave_data.append(wave)
        (self.out / f"rwords_{self.build}_{index}.hex").write_text(
            "".join(f"{int(w):08x}\n" for w in words))
        rise = LEAD_CLOCKS + 1
        fall = rise + (bits.size + lanes - 1) // lanes + GATE_HOLD_CLOCKS
        self.waves.append((wave.size, waveform.OVERSAMPLE * START_BIT, fall + SETTLE_CLOCKS, rise,
                           fall))
        return index

    def finish(self):
        """Write the source's sectors, the tables of sectors and waves, and the steps."""
        records.write_sectors(self.out / f"source_{self.build}.txt",
                              [sector for sector, _ in self.source])
        (self.out / f"sectors_{self.build}.txt").write_text(
            "".join(f"{bits}\n" for _, bits in self.source))
        (self.out / f"waves_{self.build}.txt").write_text(
            "".join(" ".join(str(v) for v in w) + "\n" for w in self.waves))
        (self.out / f"steps_{self.build}.txt").write_text("\n".join(self.steps) + "\nend\n")
        print(f"{self.build}: {len(self.steps)} steps, {len(self.source)} write sectors, "
              f"{len(self.waves)} waveforms")


def host_words(rng, count):
    return [code.random_host_words(rng) for _ in range(count)]


def write_builds(tag, build_plan):
    """Write the plan of each build into the folder named on the command line."""
    out = pathlib.Path(sys.argv[1]).resolve()
    out.mkdir(parents=True, exist_ok=True)
    for build, lanes in (("large", 8), ("small", 4)):
        print(f"{tag}: modelling the {build} build")
        build_plan(out, build, lanes)
    print(f"{tag}: wrote {out}")
