#!/usr/bin/env python3
"""Vectors for one servo wedge and one sector on the top netlist."""

import argparse
import pathlib
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1]))
from model import eq_model, srv_model, srv_top, srv_top_vectors, top_vectors  # noqa: E402

SEED = 9700
SCENARIO = "wedge_sector"
BUILDS = {"large": eq_model.LARGE, "small": eq_model.SMALL}


def wedge_sector(cfg, out, seed):
    """A wedge off the centre of an odd track, then a read at the default zone."""
    lanes = cfg["lanes"]
    name = srv_top_vectors.build_name(cfg)
    ratio = srv_top_vectors.RATE_TRACK
    fmt = srv_top_vectors.servo_fmt()
    zone, glb = srv_top_vectors.with_servo(top_vectors.default_zone(lanes),
                                           top_vectors.default_glb(), fmt, ratio)
    plan = srv_top.ServoPlan(cfg, zone, glb, top_vectors.ZONE_INDEX)
    plan.wedge(srv_top.WedgePlay(cfg, fmt, ratio, seed, track=srv_top_vectors.TRACK,
                                 offset=0.2, wedge_no=17))
    plan.read(top_vectors.Read(cfg, zone, glb, top_vectors.ZONE_INDEX, seed + 1))
    outcomes, sends, _ = srv_top.write_servo_scenario(out, plan, SCENARIO, fmt,
                                                      {top_vectors.ZONE_INDEX: zone["srv_step"]})

    # Refuse a scenario whose wedge or sector does not read in the model
    srv_top_vectors.expect([r["status"] for _, r in sends] == [srv_model.SRV_OK],
                           f"{SCENARIO} {name}: the wedge does not read")
    srv_top_vectors.expect(len(outcomes) == 1 and outcomes[0].get("decoded"),
                           f"{SCENARIO} {name}: the sector does not decode")
    print(f"wedge_sector_vectors: {name}: {plan.clocks} clocks, result sent in clock "
          f"{sends[0][0]}, sector {outcomes[0]['beats']} beats", flush=True)
    return name


def build(args):
    out, cfg = args
    return wedge_sector(cfg, out, SEED + 100 * cfg["lanes"])


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("out")
    parser.add_argument("--build", choices=["large", "small", "both"], default="both")
    args = parser.parse_args()
    out = pathlib.Path(args.out).resolve()
    out.mkdir(parents=True, exist_ok=True)
    if args.build == "both":
        top_vectors.run_builds(out, build, [SCENARIO], "wedge_sector_vectors")
        return

    # Run the one build in this process
    print(f"wedge_sector_vectors: {args.build}: running the model", flush=True)
    try:
        name = build((out, BUILDS[args.build]))
    except top_vectors.VectorError as error:
        sys.exit(f"wedge_sector_vectors: {error}")
    top_vectors.write_list(out, name, [SCENARIO])
    print(f"wedge_sector_vectors: wrote {out}")


if __name__ == "__main__":
    main()
