#!/usr/bin/env python3
"""Vectors for the write-then-read loopback test of both builds."""

import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1]))
from model import (backend, code, eq_model, frontend, records, regmap, top_vectors,  # noqa: E402
                   waveform, write_model, zone_vectors)

SEED = 7300
SECTORS = 2
ZONE_INDEX = 3
PW50 = 2.5
SNR_DB = 30.0
START_BIT = 16
LEAD_CLOCKS = 48
TAIL_CLOCKS = 64
GATE_HOLD_CLOCKS = 16
DRAIN_CLOCKS = 200000
PRECOMP = [0x0, 0x3, 0x5, 0x6, 0x9, 0xA, 0xC, 0xF]

# Status word fields that the loopback checks
STATUS_SEQ = records.field_mask("seq")
STATUS_ZONE = records.field_mask("zone_id")
STATUS_REASON = records.field_mask("reason")
STATUS_HAS_DATA = 1 << 24
STATUS_CRC_OK = 1 << 25
STATUS_CONVERGED = 1 << 26
STATUS_PARTIAL = 1 << 27
STATUS_SM2_FRAMED = 1 << 28
STATUS_ABORTED = 1 << 30
STATUS_ERROR = 1 << 31
STATUS_MASK = (STATUS_SEQ | STATUS_ZONE | STATUS_REASON | STATUS_HAS_DATA | STATUS_CRC_OK
               | STATUS_CONVERGED | STATUS_PARTIAL | STATUS_SM2_FRAMED | STATUS_ABORTED
               | STATUS_ERROR)


# Clocks after a gate fall in which the capture can still write its last beats
CAPTURE_TAIL = 40


def zone_for(lanes, detector=False):
    zone = top_vectors.default_zone(lanes)
    zone["precomp"] = list(PRECOMP)
    return zone_vectors.detector_on(zone) if detector else zone


def expected_status(seq):
    zone_id = ZONE_INDEX << records.FIELDS["zone_id"][0]
    return ((seq % records.SEQ_MOD) | zone_id | STATUS_HAS_DATA | STATUS_CRC_OK
            | STATUS_CONVERGED)


def write_sector_files(out, index, words, bits, codes):
    (out / f"words_{index}.hex").write_text("".join(f"{int(w):08x}\n" for w in words))
    (out / f"bits_{index}.bin").write_text("".join(f"{int(b)}\n" for b in bits))
    (out / f"codes_{index}.hex").write_text("".join(f"{int(c):x}\n" for c in codes))


def model_reads(cfg, zone, glb, waves, reads):
    """Run the closed-loop model over the reads as the testbench plays them.

    Each read starts one clock after the last one's play window, with its phase offset moved
    by the phase code's change since the first read. The testbench loads the next waveform one
    clock before it starts it, so the model plays that clock from the new waveform too.
    """
    starts = []
    clock = 0
    for _, _, read_clocks, _, _ in reads:
        starts.append(clock)
        clock += read_clocks + 1
    model = frontend.ReadFrontEnd(cfg, zone, glb, waves[0], reads[0][1])
    model_records = []
    first_phase = None
    for t in range(-frontend.LEAD_CLOCKS, clock):
        gate = int(any(start + rise <= t < start + fall
                       for start, (_, _, _, rise, fall) in zip(starts, reads)))
        play = None
        if t in starts:
            index = starts.index(t)
            phase = model.tim.outputs()["fe_phase"]
            if first_phase is None:
                first_phase = phase
            play = (waves[index], reads[index][1] + first_phase - phase)
        if t + 1 in starts[1:] and model.playing:
            model.front_end.wave = np.asarray(waves[starts.index(t + 1)], dtype=np.int64)
        record = model.step(gate, set_load=(t == -frontend.LEAD_CLOCKS), play=play)
        if t >= 0:
            model_records.append(record)
    return model_records, starts


def expected_records(cfg, zone, glb, sectors, model_records, starts, reads, tag):
    """Records of the reads from the back-end model on the samples the model captured."""
    engines = 16 if cfg["lanes"] == 8 else 8
    chain = backend.Backend(engines)
    expected = records.Scenario()
    for index, ((words, _), start, (_, _, _, rise, fall)) in enumerate(zip(sectors, starts, reads)):
        # Only the first sector after the commit carries the reload mark
        desc = backend.descriptor(zone, glb, ZONE_INDEX, reload=index == 0)
        span = model_records[start + rise:start + fall + CAPTURE_TAIL]
        beats = [r["cap"] for r in span if r["cap"]["beat"]]
        closes = [r["cap"] for r in span if r["cap"]["close"]]
        if closes or not beats or not beats[0]["first"] or not beats[-1]["last"]:
            sys.exit(f"{tag}: read {index} is not captured whole in the model")
        samples, erasures = top_vectors.beat_samples(beats)
        result = chain.sector(samples, erasures, desc, slot=index)
        rec = expected.captured(ZONE_INDEX, words, result, sm2_framed=bool(beats[0]["sm2_framed"]))
        print(f"{tag}: read {index}: {len(beats)} beats, {int(erasures.sum())} erasures, "
              f"converged {int(result['converged'])}, {result['global_iters']} global and "
              f"{result['local_iters']} local iterations, status {rec.status():08x}")
        if not (rec.crc_ok and rec.converged):
            sys.exit(f"{tag}: read {index} does not decode in the model")
    return expected


def main(snr_db=SNR_DB, detector=False, tag="loopback_vectors"):
    out = pathlib.Path(sys.argv[1]).resolve()
    out.mkdir(parents=True, exist_ok=True)
    rng = np.random.default_rng(SEED)
    glb = top_vectors.default_glb()

    # Draw the host words and model the write port
    sectors = []
    for index in range(SECTORS):
        words = code.random_host_words(rng)
        bits, codes = write_model.sector(words, zone_for(8), glb)
        write_sector_files(out, index, words, bits, codes)
        sectors.append((words, bits))
        print(f"{tag}: sector {index}, {bits.size} bits, "
              f"{int(np.count_nonzero(codes))} nonzero precompensation codes")

    for build, cfg in (("large", eq_model.LARGE), ("small", eq_model.SMALL)):
        lanes = cfg["lanes"]
        zone = zone_for(lanes, detector)

        # Check that the zone's fields give the bits modelled above
        for words, bits in sectors:
            again, _ = write_model.sector(words, zone, glb)
            if not np.array_equal(again, bits):
                sys.exit(f"{tag}: {build} zone gives other sector bits")

        # Turn each modelled sector into a read-back waveform behind a lead-in
        meta = []
        waves = []
        reads = []
        for index, (words, bits) in enumerate(sectors):
            lead = rng.integers(0, 2, START_BIT + lanes * LEAD_CLOCKS)
            tail = rng.integers(0, 2, lanes * TAIL_CLOCKS)
            stream = np.concatenate([lead, bits, tail])
            wave = waveform.make(stream, PW50, snr_db, gain_ref=zone["gain_init"],
                                 seed=SEED + 10 * index + lanes)
            waveform.write_hex(out / f"wave_{build}_{index}.hex", wave)
            preamble_clock = LEAD_CLOCKS + 1
            gate_fall = preamble_clock + (bits.size + lanes - 1) // lanes + GATE_HOLD_CLOCKS
            read = (wave.size, waveform.OVERSAMPLE * START_BIT, gate_fall + 16, preamble_clock,
                    gate_fall)
            meta.append(" ".join(str(v) for v in read))
            waves.append(wave)
            reads.append(read)
            print(f"{tag}: {build} waveform {index}, {wave.size} words, "
                  f"gate {preamble_clock} to {gate_fall}")
        with open(out / f"meta_{build}.txt", "w") as handle:
            handle.write(f"{SECTORS} {sectors[0][1].size} {DRAIN_CLOCKS}\n")
            handle.write("\n".join(meta) + "\n")

        # Expect one decoded record per read gate, in order, from the model when the detector
        # adapts and otherwise decoded with any iteration counts
        if detector:
            print(f"{tag}: {build}: running the closed-loop and back-end models over the reads",
                  flush=True)
            model_records, starts = model_reads(cfg, zone, glb, waves, reads)
            expected = expected_records(cfg, zone, glb, sectors, model_records, starts, reads,
                                        f"{tag}: {build}")
            expected.write(out / f"records_{build}.txt")
            last = expected.records[-1]
            with open(out / f"last_{build}.txt", "w") as handle:
                handle.write(f"{last.status():08x} {last.mask():08x}\n")
        else:
            with open(out / f"records_{build}.txt", "w") as handle:
                for index, (words, _) in enumerate(sectors):
                    handle.write(f"R {code.HOST_WORDS} 1 {expected_status(index):08x} "
                                 f"{STATUS_MASK:08x}\n")
                    handle.write("".join(f"{int(w):08x}\n" for w in words))
            last = expected_status(SECTORS - 1)
            with open(out / f"last_{build}.txt", "w") as handle:
                handle.write(f"{last:08x} {STATUS_MASK:08x}\n")

        # Program the zone over APB
        with open(out / f"apb_{build}.txt", "w") as handle:
            for line in regmap.commit_zone(ZONE_INDEX, zone, glb, lanes):
                handle.write(line + "\n")
    print(f"{tag}: wrote {out}")


if __name__ == "__main__":
    main()
