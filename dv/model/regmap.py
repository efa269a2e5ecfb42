"""Register map of the interface chapter, as register-script lines for the testbench."""

from .eq_model import TONE_DEFAULTS
from .sync_defaults import SYNC_MARGIN, SYNC_WINDOW

ID = 0x000
BUILD = 0x004
CTRL = 0x008
ZONE_SEL = 0x00C
ZONE_STATUS = 0x010
SM1 = 0x014
SM2 = 0x018
SM_LEN = 0x01C
ZONE_BASE = 0x800
ZONE_STRIDE = 64

ID_VALUE = 0x44534701
BUILD_VALUE = {8: 0x001920A8, 4: 0x000CD184}
STATUS_VALID = 1 << 8
STATUS_BUSY = 1 << 9
POLL_LIMIT = 2000

# Chosen with the default marks from the false-hit probability of every window searched
SYNC_DEFAULTS = {"sync_margin": SYNC_MARGIN, "sync_window": SYNC_WINDOW}


def field(value, width, shift):
    return (int(value) & ((1 << width) - 1)) << shift


def zone_words(zone):
    """The 16 words of a zone entry."""
    taps = list(zone["tap_init"]) + [0] * (10 - len(zone["tap_init"]))
    levels = zone["det_level"]
    words = [
        field(zone["g0"], 6, 0) | field(zone.get("ta_retrip", 0), 2, 6)
        | field(zone["g1"], 6, 8) | field(zone.get("ta_gap_step", 0), 2, 14)
        | field(zone["g2"], 6, 16) | field(zone.get("ta_release", 0), 8, 24),
        field(zone["preamble_len"], 10, 0) | field(zone.get("ta_hold", 0), 6, 10)
        | field(zone["gap_len"], 11, 16)
        | field(zone.get("tone_hyst", TONE_DEFAULTS["tone_hyst"]), 5, 27),
        field(zone["sync_tol"], 4, 0) | field(zone.get("det_mu_coef", 0), 4, 4)
        | field(zone.get("det_mu_level", 0), 4, 8) | field(zone.get("det_mu_var", 0), 4, 12)
        | field(zone["lock_timeout"], 10, 16)
        | field(zone.get("sync_window", SYNC_DEFAULTS["sync_window"]), 6, 26),
        field(zone["iter_local"], 4, 0) | field(zone.get("det_llr_scale", 0), 4, 4)
        | field(zone["iter_global"], 4, 8) | field(zone.get("det_np_enable", 0), 1, 12)
        | field(zone.get("det_level_adapt", 0), 1, 13) | field(zone["ldpc_offset"], 3, 16)
        | field(zone.get("det_var_init", 0), 12, 20),
    ]
    for first in (0, 3, 6):
        words.append(field(taps[first], 10, 0) | field(taps[first + 1], 10, 10)
                     | field(taps[first + 2], 10, 20))
    words += [
        field(taps[9], 10, 0) | field(zone.get("tone_miss", TONE_DEFAULTS["tone_miss"]), 6, 10)
        | field(zone["eq_mu_acq"], 4, 16) | field(zone["eq_mu_trk"], 4, 20)
        | field(zone["eq_leak"], 4, 24)
        | field(zone.get("sync_margin", SYNC_DEFAULTS["sync_margin"]), 4, 28),
        field(zone["eq_gear"], 16, 0) | field(zone["eq_err_thresh"], 8, 16)
        | field(zone["eq_err_limit"], 8, 24),
        field(zone["gain_init"], 8, 0) | field(zone["agc_acq"], 4, 8)
        | field(zone["agc_trk"], 4, 12) | field(zone["agc_gear"], 16, 16),
        field(zone["tim_kp_acq"], 4, 0) | field(zone["tim_kp_trk"], 4, 4)
        | field(zone["tim_ki_acq"], 4, 8) | field(zone["tim_ki_trk"], 4, 12)
        | field(zone["tim_gear"], 16, 16),
        field(zone["tim_freq"], 16, 0) | field(zone["dfe_acq"], 4, 16)
        | field(zone["dfe_trk"], 4, 20) | field(zone["asym_a"], 8, 24),
        field(zone["ta_level"], 8, 0) | field(zone["ta_clip_count"], 8, 8)
        | field(zone["pole_code"], 4, 16) | field(zone["pole_ta"], 4, 20)
        | field(zone["tone_window"], 8, 24),
        field(levels[0], 7, 0) | field(levels[1], 7, 8) | field(levels[2], 7, 16)
        | field(levels[3], 7, 24),
        field(levels[4], 7, 0) | field(levels[5], 7, 8) | field(levels[6], 7, 16)
        | field(levels[7], 7, 24),
        sum(field(p, 4, 4 * k) for k, p in enumerate(zone["precomp"])),
    ]
    return words


def commit_zone(zone_index, zone, glb, lanes):
    """Check the identity, write the globals and the entry, commit, and wait for the set."""
    lines = [f"R {ID:03x} {ID_VALUE:08x} ffffffff",
             f"R {BUILD:03x} {BUILD_VALUE[lanes]:08x} ffffffff"]
    ctrl = field(glb["eq_freeze"], 1, 0) | field(glb["loop_freeze"], 1, 1) \
        | field(glb["ta_enable"], 1, 2)
    lines += [f"W {CTRL:03x} {ctrl:08x}", f"W {SM1:03x} {glb['sm1']:08x}",
              f"W {SM2:03x} {glb['sm2']:08x}", f"W {SM_LEN:03x} {glb['sm_len']:08x}"]
    base = ZONE_BASE + ZONE_STRIDE * zone_index
    for w, word in enumerate(zone_words(zone)):
        lines.append(f"W {base + 4 * w:03x} {word:08x}")
    for w, word in enumerate(zone_words(zone)):
        lines.append(f"R {base + 4 * w:03x} {word:08x} ffffffff")
    lines.append(f"W {ZONE_SEL:03x} {zone_index:08x}")
    status = STATUS_VALID | zone_index
    mask = STATUS_VALID | STATUS_BUSY | 0x1F
    lines.append(f"P {ZONE_STATUS:03x} {status:08x} {mask:08x} {POLL_LIMIT}")
    return lines
