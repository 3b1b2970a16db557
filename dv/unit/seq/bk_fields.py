# =============================================================================
# bk_fields.py : packing of the bk_pkg records used by the unit tests
# =============================================================================

# Field lists are written MSB first, as the packed structs in bk_pkg declare
# them.

from bk_layout import COL_REF, COL_REF_W, JOB, JOB_W, ctx_array, ctx_word

SHOT = [("live", 1), ("zoom", 1), ("parity", 1), ("bank", 1), ("ctx", 2),
        ("first", 1)]
COL_INFO = [("bank", 1), ("coarse", COL_REF_W), ("zoom", COL_REF_W)]
RD_BEAT = [("job", JOB_W), ("seg", 2), ("pair", 9), ("hist1", 12),
           ("hist0", 12), ("trunc1", 12), ("trunc0", 12), ("last", 1)]

SEQ_INIT, SEQ_IDLE, SEQ_RUN, SEQ_STOPPING, SEQ_ABORTING = range(5)
JOB_REF, JOB_COARSE, JOB_ZOOM = range(3)
SEG_SPAN_ENTRY, SEG_GATE_ENTRY, SEG_BINS = range(3)


def width(fields):
    return sum(w for _, w in fields)


def pack(fields, values):
    word = 0
    for name, w in fields:
        value = values.get(name, 0)
        assert 0 <= value < (1 << w), f"{name}={value} does not fit {w} bits"
        word = (word << w) | value
    return word


def unpack(fields, word):
    out = {}
    for name, w in reversed(fields):
        out[name] = word & ((1 << w) - 1)
        word >>= w
    return out


def default_ctx(**changes):
    """Context with the reset values of the shadow registers."""
    ctx = dict(shots_coarse=128, shots_zoom=128, columns=1, g=4, quantum=1,
               hist_start=256, dead_time=512, ref_start=768, ref_min=4,
               ref_enable=1, pre_len_log2=6, guard=0, live_floor=8, k=0x50,
               radius=2)
    ctx.update(changes)
    return ctx


def pack_ctx_array(ctxs):
    """seq_ctx_t [NUM_CTX-1:0], element 0 in the low bits."""
    return ctx_array([ctx_word(**ctx) for ctx in ctxs], view="seq")


def unpack_beat(word):
    beat = unpack(RD_BEAT, word)
    beat["job"] = unpack(JOB, beat["job"])
    return beat


def unpack_col_info(word):
    """col_info_t as the bank and a dict of col_ref_t fields per column."""
    info = unpack(COL_INFO, word)
    info["coarse"] = unpack(COL_REF, info["coarse"])
    info["zoom"] = unpack(COL_REF, info["zoom"])
    return info
