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
ZONE_WORDS = 16
READERS = 0x05C
LAST_READERS = 0x060
ZONE_TWO_BASE = 0x400
ZONE_TWO_STRIDE = 32
ZONE_TWO_WORDS = 8

ID_VALUE = 0x44534701
BUILD_VALUE = {8: 0x001920A8, 4: 0x000CD184}
READERS_VALUE = {8: 2, 4: 1}
STATUS_VALID = 1 << 8
STATUS_BUSY = 1 << 9
POLL_LIMIT = 2000

# Chosen with the default marks from the false-hit probability of every window searched
SYNC_DEFAULTS = {"sync_margin": SYNC_MARGIN, "sync_window": SYNC_WINDOW}


def field(value, width, shift):
    return (int(value) & ((1 << width) - 1)) << shift


def zone_words(zone):
    """The 16 words of a zone entry at 0x800 (words 0 to 15)."""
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


def readers_of(lanes):
    """Reader count of the build with this lane count."""
    return READERS_VALUE[lanes]


def zone_two_words(zone):
    """The eight two-reader words (16 to 23) of a zone entry, 0 for fields the dict lacks."""
    pri = list(zone.get("comb_tap_pri", [])) + [0] * (10 - len(zone.get("comb_tap_pri", [])))
    sec = list(zone.get("comb_tap_sec", [])) + [0] * (10 - len(zone.get("comb_tap_sec", [])))

    def three(taps, first):
        return (field(taps[first], 10, 0) | field(taps[first + 1], 10, 10)
                | field(taps[first + 2], 10, 20))

    return [
        three(pri, 0) | field(zone.get("two_reader", 0), 1, 30)
        | field(zone.get("primary", 0), 1, 31),
        three(pri, 3),
        three(pri, 6),
        field(pri[9], 10, 0) | field(zone.get("rd_delay", 0), 4, 10)
        | field(zone.get("sec_agc_shift", 0), 4, 16) | field(zone.get("sec_ofs_shift", 0), 4, 20)
        | field(zone.get("sec_amp_target", 0), 8, 24),
        three(sec, 0),
        three(sec, 3),
        three(sec, 6),
        field(sec[9], 10, 0) | field(zone.get("sec_gain_init", 0), 8, 16)
        | field(zone.get("sec_asym_a", 0), 8, 24),
    ]


def zone_two_address(zone_index, word):
    """Address of two-reader word (16 to 23) of a zone entry."""
    return ZONE_TWO_BASE + ZONE_TWO_STRIDE * zone_index + 4 * (word - ZONE_WORDS)


def zone_entry_writes(zone_index, zone):
    """(address, word) of all 24 words of a zone entry, words 0 to 15 first.

    The table is not reset, so a writer that programs an entry for a later
    commit should write the two-reader words as well, 0 for a one-reader zone.
    """
    base = ZONE_BASE + ZONE_STRIDE * zone_index
    writes = [(base + 4 * w, word) for w, word in enumerate(zone_words(zone))]
    writes += [(zone_two_address(zone_index, ZONE_WORDS + w), word)
               for w, word in enumerate(zone_two_words(zone))]
    return writes


def zone_two_readback(zone, lanes):
    """What the two-reader words read back, 0 in a one-reader build."""
    if readers_of(lanes) < 2:
        return [0] * ZONE_TWO_WORDS
    return zone_two_words(zone)


def last_readers_word(info, lanes):
    """LAST_READERS of a reader status dict (amp0, amp1, primary, two_reader, fallback)."""
    word = field(info.get("amp0", 0), 8, 0)
    if readers_of(lanes) > 1:
        word |= (field(info.get("amp1", 0), 8, 8) | field(info.get("primary", 0), 1, 16)
                 | field(info.get("two_reader", 0), 1, 17)
                 | field(info.get("fallback", 0), 1, 18))
    return word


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

    # Write the two-reader words too, because the table is not reset
    two_words = zone_two_words(zone)
    for w, word in enumerate(two_words):
        lines.append(f"W {zone_two_address(zone_index, ZONE_WORDS + w):03x} {word:08x}")
    for w, word in enumerate(zone_two_readback(zone, lanes)):
        lines.append(f"R {zone_two_address(zone_index, ZONE_WORDS + w):03x} {word:08x} ffffffff")
    lines.append(f"W {ZONE_SEL:03x} {zone_index:08x}")
    status = STATUS_VALID | zone_index
    mask = STATUS_VALID | STATUS_BUSY | 0x1F
    lines.append(f"P {ZONE_STATUS:03x} {status:08x} {mask:08x} {POLL_LIMIT}")
    return lines


# Interrupt bits
INT_STATUS = 0x020
INT_ENABLE = 0x024
LAST_STATUS = 0x028
INT_RECORD = 1 << 0
INT_RECORD_ERROR = 1 << 1
INT_OVERRUN = 1 << 2
INT_WR_DONE = 1 << 3
INT_WR_ERROR = 1 << 4
INT_COMMIT = 1 << 5
INT_CHAN_RESET = 1 << 6
INT_SRV_RESULT = 1 << 7
INT_SRV_ERROR = 1 << 8
INT_ALL = 0x1FF

# Servo format, template and steps
SRV_PRE = 0x040
SRV_SAM = 0x044
SRV_FIELDS = 0x048
SRV_BURST = 0x04C
SRV_PHASE = 0x050
SRV_GAIN = 0x054
SRV_WEAK = 0x058
SRV_TEMPLATE = 0x100
SRV_STEP = 0x180
SRV_STEP_RESET = 0x1000
SRV_STEP_RANGE = (0x1000, 0x4000)

# Servo result
SRV_STATUS = 0x080
SRV_SAM_POS = 0x084
SRV_TRACK = 0x088
SRV_WEDGE = 0x08C
SRV_BURST_MAG = 0x090
SRV_AMP = 0x0A0
SRV_COUNT = 0x0A4

# Format fields as (register, low bit, width, lowest, highest, multiple)
SRV_FORMAT_FIELDS = {
    "pre_len": (SRV_PRE, 0, 9, 32, 256, 1),
    "settle": (SRV_PRE, 16, 6, 12, 63, 1),
    "dft_len": (SRV_PRE, 24, 7, 8, 64, 4),
    "sam": (SRV_SAM, 0, 16, 0, 0xFFFF, 1),
    "sam_len": (SRV_SAM, 16, 5, 8, 16, 1),
    "sam_window": (SRV_SAM, 24, 4, 0, 15, 1),
    "sam_tol": (SRV_SAM, 28, 2, 0, 3, 1),
    "track_bits": (SRV_FIELDS, 0, 5, 1, 24, 1),
    "wedge_bits": (SRV_FIELDS, 8, 4, 0, 12, 1),
    "burst_len": (SRV_BURST, 0, 7, 16, 64, 1),
    "burst_gap": (SRV_BURST, 8, 5, 0, 31, 1),
    "burst_edge": (SRV_BURST, 16, 3, 1, 7, 1),
    "phase_ofs": (SRV_PHASE, 0, 16, 0, 0xFFFF, 1),
    "gain": (SRV_GAIN, 0, 8, 0, 0xFF, 1),
    "weak": (SRV_WEAK, 0, 12, 0, 4095, 1),
}
SRV_FORMAT_REGISTERS = (SRV_PRE, SRV_SAM, SRV_FIELDS, SRV_BURST, SRV_PHASE, SRV_GAIN, SRV_WEAK)


def srv_sam_places(window):
    """Candidate places either side of the expected one, K = floor((window + 2) / 4)."""
    return (int(window) + 2) // 4


def srv_sam_accepted(fmt):
    """True when SRV_SAM takes the SAM length, window and tolerance of fmt.

    A write is refused unless srv_sam_len >= 2 K + 2 srv_sam_tol + 1.
    """
    places = srv_sam_places(fmt["sam_window"])
    return int(fmt["sam_len"]) >= 2 * places + 2 * int(fmt["sam_tol"]) + 1


def srv_format_in_range(fmt):
    """True when every format field lies in its register range and SRV_SAM takes its fields."""
    if not srv_sam_accepted(fmt):
        return False
    for name, (_, _, _, lowest, highest, multiple) in SRV_FORMAT_FIELDS.items():
        value = int(fmt[name])
        if not lowest <= value <= highest or value % multiple:
            return False
    return True


def srv_format_words(fmt):
    """Values of the seven format registers, keyed by address."""
    words = dict.fromkeys(SRV_FORMAT_REGISTERS, 0)
    for name, (address, low, width, _, _, _) in SRV_FORMAT_FIELDS.items():
        words[address] |= field(fmt[name], width, low)
    return words


def srv_register_reset(lanes=8):
    """Reset values of the format registers, the template and the steps, keyed by address."""
    from .srv_model import DEFAULT_FMT
    values = srv_format_words(DEFAULT_FMT)
    for i, entry in enumerate(DEFAULT_FMT["template"]):
        values[SRV_TEMPLATE + 4 * i] = field(entry, 8, 0)
    for z in range(32):
        values[SRV_STEP + 4 * z] = SRV_STEP_RESET
    return values


def srv_program(fmt, steps):
    """Register-script lines that load a servo format, its template and zone steps.

    steps maps zone index to srv_step. Each value is read back. The values take
    effect at the next commit.
    """
    assert srv_format_in_range(fmt), "servo format outside the register ranges"
    lines = []
    writes = list(srv_format_words(fmt).items())
    writes += [(SRV_TEMPLATE + 4 * i, field(v, 8, 0)) for i, v in enumerate(fmt["template"])]
    for zone_index, step in sorted(steps.items()):
        assert SRV_STEP_RANGE[0] <= step <= SRV_STEP_RANGE[1], "srv_step outside its range"
        writes.append((SRV_STEP + 4 * zone_index, field(step, 16, 0)))
    for address, value in writes:
        lines.append(f"W {address:03x} {value:08x}")
    for address, value in writes:
        lines.append(f"R {address:03x} {value:08x} ffffffff")
    return lines


def srv_result_words(res):
    """Expected values of the servo result registers, keyed by address."""
    words = {
        SRV_STATUS: field(res["status"], 3, 0) | field(res["valid"], 8, 8)
        | field(res.get("reader", 0), 1, 16),
        SRV_SAM_POS: field(res["sam_pos"], 12, 0),
        SRV_TRACK: field(res["track"], 24, 0),
        SRV_WEDGE: field(res["wedge"], 12, 0),
        SRV_AMP: field(res["amp"], 27, 0),
    }
    for k in range(4):
        words[SRV_BURST_MAG + 4 * k] = field(res["burst"][k], 27, 0)
    return words


def srv_int_bits(res):
    """INT_STATUS bits that a presented servo result sets."""
    from .srv_model import SRV_OK
    return INT_SRV_RESULT | (INT_SRV_ERROR if res["status"] != SRV_OK else 0)
