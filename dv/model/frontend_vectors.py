#!/usr/bin/env python3
"""Vectors for the closed-loop read front-end test of both builds."""

import pathlib
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1]))
from model import eq_model, top_vectors  # noqa: E402

SEED = 9200


def main():
    out = pathlib.Path(sys.argv[1]).resolve()
    out.mkdir(parents=True, exist_ok=True)
    for build, cfg in (("large", eq_model.LARGE), ("small", eq_model.SMALL)):
        print(f"frontend_vectors: {build}: running the closed-loop model over one sector")
        scenario = top_vectors.Scenario(cfg, SEED)
        top_vectors.write_scenario(out / "sector", scenario, check_data=False,
                                   check_records=True, registers=False)
        top_vectors.write_list(out, build, ["sector"])
    print(f"frontend_vectors: wrote {out}")


if __name__ == "__main__":
    main()
