#!/usr/bin/env python3
"""Write the decoder unit-test vectors into the folder given as the argument."""

import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1]))
from model import code, ldpc_model, vecio  # noqa: E402

SEED = 7300
RATE = code.INFO_BITS / code.CODE_BITS
SEARCH_TRIES = 40


def channel(rng, ebn0_db, scale):
    """A random codeword and its quantized channel LLRs over a binary AWGN channel."""
    cw = code.encode(code.info_bits(code.random_host_words(rng)))
    sigma = np.sqrt(1.0 / (2.0 * RATE * 10 ** (ebn0_db / 10.0)))
    y = (1.0 - 2.0 * cw) + sigma * rng.standard_normal(cw.size)
    llr = np.clip(np.round(2.0 * y / sigma**2 * scale), -32, 31).astype(np.int64)
    return cw, llr.reshape(code.BLOCK_COLS, code.CIRC)


def find_last_flip(rng):
    # Search for a sector whose decisions first form a codeword in an iteration that changed one
    for _ in range(SEARCH_TRIES):
        cw, chn = channel(rng, 4.0, 2.0)
        trace = []
        ldpc_model.decode(chn, 30, 1, trace=trace)
        for n, step in enumerate(trace, start=1):
            if step["satisfied"] and not step["changed"]:
                break
            if step["codeword"] and step["changed"] and n >= 2:
                return cw, chn, n
    raise SystemExit("no last-flip sector found")


def find_early_stop(rng, iterations, limit):
    # Search for a sector that converges and stops after exactly this many iterations
    for ebn0_db in (6.0, 5.5, 5.0, 4.7, 4.4):
        for _ in range(SEARCH_TRIES // 4):
            cw, chn = channel(rng, ebn0_db, 2.0)
            result = ldpc_model.decode(chn, limit, 1)
            if result["converged"] and result["local_iters"] == iterations:
                return cw, chn
    raise SystemExit(f"no sector found that stops after {iterations} iterations")


def main():
    out = pathlib.Path(sys.argv[1])
    out.mkdir(parents=True, exist_ok=True)
    rng = np.random.default_rng(SEED)
    cases = []

    def add(name, chn, iter_local, offset, cancel_mode=0, cancel_at=0, cw=None, want=None):
        # Decode with the model and write one case
        result = ldpc_model.decode(chn, iter_local, offset)
        if cw is not None and result["converged"]:
            wrong = int((result["decisions"].reshape(-1) != cw[: code.INFO_BITS]).sum())
            if wrong:
                raise SystemExit(f"{name}: converged to another codeword ({wrong} bits)")
        if want is not None:
            for key, value in want.items():
                if result[key] != value:
                    raise SystemExit(f"{name}: model gives {key} {result[key]}, case needs {value}")
        vecio.write_llr_words(out / f"{name}.chn", chn)
        vecio.write_llr_words(out / f"{name}.ext", result["ext"])
        vecio.write_bit_words(out / f"{name}.res", result["decisions"])
        cases.append(f"{name} {iter_local} {offset} {cancel_mode} {cancel_at} "
                     f"{result['local_iters']} {int(result['converged'])}")
        print(f"ldpc vectors: {name}: limit {iter_local}, offset {offset}, "
              f"{result['local_iters']} iterations, converged {int(result['converged'])}")

    # Clean codeword with mixed magnitudes, including -32
    cw = code.encode(code.info_bits(code.random_host_words(rng)))
    mag = rng.integers(8, 33, size=cw.size)
    chn = np.where(cw == 0, np.minimum(mag, 31), -mag).reshape(code.BLOCK_COLS, code.CIRC)
    add("clean", chn, 4, 1, cw=cw, want={"local_iters": 1, "converged": True})

    # Noisy codeword that needs several iterations
    cw, chn = channel(rng, 4.2, 2.0)
    add("noisy", chn, 12, 1, cw=cw, want={"converged": True})

    # Last wrong bit flips in the final allowed iteration
    cw, chn, limit = find_last_flip(rng)
    add("last_flip", chn, limit, 1, cw=cw, want={"local_iters": limit, "converged": True})

    # Word that does not converge
    cw, chn = channel(rng, 2.8, 2.0)
    add("no_converge", chn, 3, 2, want={"local_iters": 3, "converged": False})

    # Limit of zero runs one iteration
    cw, chn = channel(rng, 4.5, 2.0)
    add("zero_limit", chn, 0, 1, want={"local_iters": 1})

    # Offsets 0 and 7, and strong LLRs that saturate the APP values
    cw, chn = channel(rng, 4.2, 2.0)
    add("offset0", chn, 10, 0)
    cw, chn = channel(rng, 4.5, 1.0)
    add("offset7", chn, 6, 7)
    cw, chn = channel(rng, 4.0, 8.0)
    add("saturate", chn, 8, 1)

    # Cancels before and during the write-back
    cw, chn = channel(rng, 4.2, 2.0)
    add("cancel_load", chn, 8, 1, cancel_mode=1, cancel_at=60)
    add("cancel_iter", chn, 8, 1, cancel_mode=1, cancel_at=700)
    add("cancel_writeback", chn, 8, 1, cancel_mode=2, cancel_at=5)

    # Early termination after two and after three iterations
    for iterations in (2, 3):
        cw, chn = find_early_stop(rng, iterations, 8)
        add(f"stop{iterations}", chn, 8, 1, cw=cw,
            want={"local_iters": iterations, "converged": True})

    vecio.write_lines(out / "cases.txt", cases)
    print(f"ldpc vectors: {len(cases)} cases written")
    return 0


if __name__ == "__main__":
    sys.exit(main())
