#!/usr/bin/env python3
"""Vectors for the tone sequence at 21 dB through dsg_top."""

import pathlib
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1]))
from model import corner_vectors, top_vectors  # noqa: E402

SCENARIO = "tones_21db"


def build(args):
    out, cfg = args
    build_name = "large" if cfg["lanes"] == 8 else "small"
    plan = corner_vectors.tone_21db_plan(cfg)
    outcomes = top_vectors.write_plan_scenario(out, plan, SCENARIO)
    corner_vectors.check_tones_21db(plan, outcomes, build_name)
    return build_name


def main():
    out = pathlib.Path(sys.argv[1]).resolve()
    out.mkdir(parents=True, exist_ok=True)
    top_vectors.run_builds(out, build, [SCENARIO], "corner_21db_vectors")


if __name__ == "__main__":
    main()
