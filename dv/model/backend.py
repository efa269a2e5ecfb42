"""Back-end model of one sector: detector passes and decoder runs in turn."""

import numpy as np

from . import code, det_model, ldpc_model

DETECTOR_FIELDS = ("det_var_init", "det_mu_coef", "det_mu_level", "det_mu_var", "det_llr_scale",
                   "det_np_enable", "det_level_adapt")


def descriptor(zone, glb, zone_id, reload, global_iter=0, no_sums=0):
    """Descriptor of a sector captured with this zone set, as the buffer samples it.

    reload is the buffer's mark: the sector is the first after a commit to
    reach a first pass. no_sums is the read sequencer's flag of a sector that
    fell back to one reader, whose first pass must not apply its sums.
    """
    desc = {
        "zone_id": int(zone_id),
        "reload": int(bool(reload)),
        "target_g0": int(zone["g0"]),
        "target_g1": int(zone["g1"]),
        "target_g2": int(zone["g2"]),
        "det_level": [int(v) for v in zone["det_level"]],
        "iter_local": int(zone["iter_local"]),
        "iter_global": int(zone["iter_global"]),
        "ldpc_offset": int(zone["ldpc_offset"]),
        "sm_tail": int(glb["sm2"]) & 0xF,
        "global_iter": int(global_iter),
        "no_sums": int(bool(no_sums)),
    }
    for name in DETECTOR_FIELDS:
        desc[name] = int(zone.get(name, 0))
    return desc


class Backend:
    """Detector set and decoder, fed sectors in the order their first passes start."""

    def __init__(self, engines):
        self.engines = engines
        self.detector = det_model.DetectorSet(engines)

    def reset(self):
        self.detector.reset()

    def sector(self, samples, erasures, desc, slot, first_pass_cancelled=False):
        """Iterate one captured sector until it is done.

        A sector is done after a decoder run that converged or that completed
        the zone's bound on global iterations (a bound of zero is taken as
        one). With first_pass_cancelled the first pass is cancelled by reclaim
        and nothing is decoded. The result holds the decided information bits
        of the last run, converged, global_iters (runs completed), local_iters
        (of the last run), sums_applied and the per-iteration history.
        """
        if first_pass_cancelled:
            self.detector.run_pass(samples, erasures, None, dict(desc, global_iter=0), slot,
                                   cancel=True)
            return None
        bound = max(int(desc["iter_global"]), 1)
        prior = np.zeros(code.CODE_BITS, dtype=np.int64)
        history = []
        sums_applied = False
        for g in range(bound):
            chn, applied = self.detector.run_pass(samples, erasures, prior,
                                                  dict(desc, global_iter=g), slot)
            if g == 0:
                sums_applied = applied
            result = ldpc_model.decode(chn.reshape(code.BLOCK_COLS, code.CIRC),
                                       desc["iter_local"], desc["ldpc_offset"])
            history.append({"local_iters": result["local_iters"],
                            "converged": result["converged"], "chn": chn})
            prior = result["ext"].reshape(-1)
            if result["converged"]:
                break
        return {
            "info": result["decisions"].reshape(-1).astype(np.uint8),
            "converged": result["converged"],
            "global_iters": len(history),
            "local_iters": result["local_iters"],
            "sums_applied": bool(sums_applied),
            "history": history,
        }


def run_sector(samples, erasures, target, sm_tail, iter_local, iter_global, offset, engines,
               fixed=True, tables=None):
    """One sector with the detector's fixed release tables, the zone fields all zero.

    With fixed=False the detector and decoder run in floating point.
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
