# =============================================================================
# bk_layout.py : bit layouts of the bk_pkg records for testbenches
# =============================================================================

# Fields are listed MSB first, as in the packed structs of bk_pkg.

NUM_CTX = 4
TAPS = 16

CHAN_CFG = [("offset", 16), ("skew", 10), ("gate_start", 10), ("gate_end", 10), ("enable", 1)]
CHAN_CFG_W = sum(w for _, w in CHAN_CFG)

CTX = [
    ("shots_coarse", 12), ("shots_zoom", 12), ("columns", 7), ("g", 3),
    ("quantum", 4), ("hist_start", 10), ("dead_time", 10), ("ref_start", 14),
    ("ref_min", 12), ("ref_enable", 1), ("pre_len_log2", 3), ("guard", 6),
    ("live_floor", 12), ("k", 8), ("radius", 4), ("zradius", 4),
    ("walk", 16 * 16),
    ("tmpl_coarse", 16 * TAPS), ("tmpl_zoom", 16 * TAPS),
    ("xt_range", 6), ("xt_adapt", 1), ("xt_hold", 4), ("xt_dt_gain", 8),
    ("xt_mu", 16), ("xt_eps", 16), ("xt_align", 6),
]
CTX_W = sum(w for _, w in CTX)

CTX_DEFAULT = {
    "shots_coarse": 128, "shots_zoom": 128, "columns": 1, "g": 4,
    "quantum": 1, "hist_start": 512, "dead_time": 512, "ref_start": 768,
    "ref_min": 4, "ref_enable": 1, "pre_len_log2": 6, "guard": 0,
    "live_floor": 8, "k": 0x50, "radius": 2, "zradius": 4, "walk": [0] * 16,
    "tmpl_coarse": [0] * 6 + [0x2000, 0x4000, 0x2000] + [0] * 7,
    "tmpl_zoom": [0] * 5 + [0x2000, 0x4000, 0x4000, 0x4000, 0x2000] + [0] * 6,
    "xt_range": 32, "xt_adapt": 1, "xt_hold": 4, "xt_dt_gain": 0x08,
    "xt_mu": 0x2000, "xt_eps": 0x0100, "xt_align": 32,
}

CHAN_DEFAULT = {"offset": 0, "skew": 0, "gate_start": 0, "gate_end": 703, "enable": 1}

# Context views, the fields each unit reads (the *_ctx_t and *_chan_t
# structs of bk_pkg), kept in ctx_t and chan_cfg_t order
CTX_VIEWS = {
    "ingress": ("hist_start", "dead_time", "ref_start", "ref_enable"),
    "admit": ("g", "quantum"),
    "seq": ("shots_coarse", "shots_zoom", "columns"),
    "dsp": ("ref_min", "ref_enable"),
    "pileup": ("shots_coarse", "shots_zoom", "dead_time", "pre_len_log2", "guard",
               "live_floor"),
    "xtalk": ("pre_len_log2", "k", "xt_range", "xt_adapt", "xt_hold", "xt_dt_gain", "xt_mu",
              "xt_eps", "xt_align"),
    "mfilt": ("tmpl_coarse", "tmpl_zoom"),
    "peak": ("shots_coarse", "shots_zoom", "k", "radius", "zradius", "xt_range"),
    "range": ("hist_start", "ref_start", "walk"),
}

CHAN_VIEWS = {
    "ingress": ("skew", "gate_start", "gate_end", "enable"),
    "pileup": ("gate_start", "gate_end"),
    "range": ("offset",),
}


def view_fields(fields, names):
    """The fields of a view, in the order of the full layout."""
    return [(name, width) for name, width in fields if name in names]

JOB = [("kind", 2), ("ch", 5), ("ctx", 2), ("drop", 1), ("no_ref", 1),
       ("overrun", 1), ("col_first", 1), ("col_last", 1), ("per_last", 1),
       ("bank", 1), ("col_addr", 6), ("col_seq", 16)]
JOB_W = sum(w for _, w in JOB)

COL_REF = [("valid", 1), ("addr", 6), ("seq", 16), ("ctx", 2), ("drop", 1),
           ("overrun", 1)]
COL_REF_W = sum(w for _, w in COL_REF)

ZWIN = [("valid", 1), ("start", 13)]
ZWIN_W = sum(w for _, w in ZWIN)

T0_STATS = [("sum", 18), ("moment", 24), ("start", 10), ("no_ref", 1)]

CAND = [("zoom", 1), ("pos", 13), ("f", 23), ("p", 25), ("q", 26), ("intensity", 16),
        ("confidence", 8), ("sat", 1)]
CAND_W = sum(w for _, w in CAND)

ITEM_CAND = 0
ITEM_JOB_END = 1

SHOT = [("live", 1), ("zoom", 1), ("parity", 1), ("bank", 1), ("ctx", 2),
        ("first", 1)]


def taps_word(taps):
    """Pack signed 16-bit entries, entry 0 in the low bits (tap_t [TAPS-1:0])."""
    word = 0
    for tap in reversed(list(taps)):
        word = (word << 16) | (int(tap) & 0xFFFF)
    return word


def pack(fields, values):
    """Pack a dict (missing fields are zero) into an integer, MSB first."""
    word = 0
    for name, width in fields:
        value = values.get(name, 0)
        if isinstance(value, (list, tuple)):
            value = taps_word(value)
        value = int(value)
        # signed fields are given as plain integers
        assert -(1 << (width - 1)) <= value < (1 << width), f"{name}={value} exceeds {width} bits"
        value &= (1 << width) - 1
        word = (word << width) | value
    return word


def unpack(fields, word):
    """Inverse of pack."""
    values = {}
    for name, width in reversed(fields):
        values[name] = word & ((1 << width) - 1)
        word >>= width
    return values


def ctx_word(**changes):
    """One ctx_t word from the defaults and the changes given."""
    values = dict(CTX_DEFAULT)
    values.update(changes)
    return pack(CTX, values)


def ctx_array(words, view=None):
    """ctx_t [NUM_CTX-1:0] from a list of ctx_t words, slot 0 first, or the
    array of a unit's view of them."""
    words = list(words) + [words[-1]] * (NUM_CTX - len(words))
    fields = CTX if view is None else view_fields(CTX, CTX_VIEWS[view])
    width = sum(w for _, w in fields)
    value = 0
    for word in reversed(words):
        value = (value << width) | pack(fields, unpack(CTX, word))
    return value


def chan_array(per_ctx, num_ch, view=None):
    """chan_cfg_t [NUM_CTX-1:0][num_ch-1:0] from per-context lists of dicts,
    or the array of a unit's view of them."""
    per_ctx = list(per_ctx) + [per_ctx[-1]] * (NUM_CTX - len(per_ctx))
    fields = CHAN_CFG if view is None else view_fields(CHAN_CFG, CHAN_VIEWS[view])
    width = sum(w for _, w in fields)
    value = 0
    for chans in reversed(per_ctx):
        for ch in reversed(range(num_ch)):
            cfg = dict(CHAN_DEFAULT)
            cfg.update(chans[ch] if ch < len(chans) else {})
            value = (value << width) | pack(fields, cfg)
    return value


def col_info_word(bank, coarse, zoom):
    """col_info_t from the bank and two dicts of col_ref_t fields."""
    return (((bank << COL_REF_W) | pack(COL_REF, coarse)) << COL_REF_W) | pack(COL_REF, zoom)


def item_word(kind, job, double_talk=0, cand=None):
    """pk_item_t from the item kind, a dict of job_t fields and a dict of cand_t fields."""
    word = (kind << JOB_W) | pack(JOB, job)
    word = (word << 1) | double_talk
    return (word << CAND_W) | pack(CAND, cand or {})
