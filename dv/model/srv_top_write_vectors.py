#!/usr/bin/env python3
"""Vectors for a write gate inside a servo wedge, in the loopback test of both builds."""

import pathlib
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1]))
from model import (eq_model, frontend, loopback_vectors, regmap, srv_model, srv_top,  # noqa: E402
                   top_vectors, waveform)

SEED = 9990
TRACK = 0x2D3
RATE = 8.0
SERVO_GAIN = 144
# Write gate in clocks after the servo gate's rise, well inside srv_hold
WRITE_AFTER = 40
WRITE_CLOCKS = 16
TAIL_CLOCKS = 160


def main():
    out = pathlib.Path(sys.argv[1]).resolve()
    loopback_vectors.main(tag="srv_top_write_vectors")
    fmt = dict(srv_model.DEFAULT_FMT, gain=SERVO_GAIN)
    for build, cfg in (("large", eq_model.LARGE), ("small", eq_model.SMALL)):
        lanes = cfg["lanes"]
        zone = dict(loopback_vectors.zone_for(lanes), srv_step=srv_top.step_of(RATE))
        glb = dict(top_vectors.default_glb(), srv_fmt=fmt)

        # The loops stand at the set's initial values when the wedge comes, as after the load
        wedge = srv_top.WedgePlay(cfg, fmt, RATE, SEED + lanes, track=TRACK, wedge_no=21)
        clocks = max(wedge.play_clocks, wedge.fall_offset + TAIL_CLOCKS)
        rise, fall = wedge.gate_offset, wedge.fall_offset
        _, model = frontend.run_plan(cfg, zone, glb, clocks,
                                     [(0, wedge.wave, wedge.phase_offset)], [], (),
                                     [(rise, fall)])
        sends = model.srv_events
        if len(sends) != 1 or sends[0][1]["status"] != srv_model.SRV_OK:
            sys.exit(f"srv_top_write_vectors: {build}: the wedge does not read, {sends}")
        result = sends[0][1]
        print(f"srv_top_write_vectors: {build}: wedge gate {rise} to {fall}, result {result}",
              flush=True)

        waveform.write_hex(out / f"servo_{build}.hex", wedge.wave)
        (out / f"wedge_{build}.txt").write_text(
            f"{wedge.wave.size} {wedge.phase_offset} {clocks} {rise} {fall} "
            f"{rise + WRITE_AFTER} {rise + WRITE_AFTER + WRITE_CLOCKS} "
            f"{srv_model.pack_result(result):x}\n")

        # Load the servo format and step ahead of the commit
        apb = out / f"apb_{build}.txt"
        lines = regmap.srv_program(fmt, {loopback_vectors.ZONE_INDEX: zone["srv_step"]})
        apb.write_text("\n".join(lines) + "\n" + apb.read_text())
    print(f"srv_top_write_vectors: wrote {out}")


if __name__ == "__main__":
    main()
