"""Back-end model of one sector: detector passes and decoder runs in turn."""

import numpy as np

from . import code, det_model, ldpc_model


def run_sector(samples, erasures, target, sm_tail, iter_local, iter_global, offset, engines,
               fixed=True, tables=None):
    """Iterate detector and decoder over one captured sector until it is done.

    A sector is done after a decoder run that converged or that completed the
    zone's bound on global iterations (a bound of zero is taken as one). The
    result holds the decided information bits of the last run, converged,
    global_iters (runs completed), local_iters (of the last run) and the
    per-iteration history.
    """
    bound = max(int(iter_global), 1)
    prior = None
    history = []
    for g in range(bound):
        chn = det_model.det_pass(samples, erasures, prior, target, sm_tail, g, engines,
                                 tables=tables, fixed=fixed)
        result = ldpc_model.decode(chn.reshape(code.BLOCK_COLS, code.CIRC), iter_local, offset,
                                   fixed=fixed)
        history.append({"local_iters": result["local_iters"], "converged": result["converged"]})
        prior = result["ext"].reshape(-1)
        if result["converged"]:
            break
    return {
        "info": result["decisions"].reshape(-1).astype(np.uint8),
        "converged": result["converged"],
        "global_iters": len(history),
        "local_iters": result["local_iters"],
        "sums_applied": False,
        "history": history,
    }
