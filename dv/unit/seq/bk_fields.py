# =============================================================================
# bk_fields.py : packing of the bk_pkg records used by the unit tests
# =============================================================================

# Field lists are written MSB first, as the packed structs in bk_pkg declare
# them.

from bk_layout import ctx_array, ctx_word

SHOT = [("live", 1), ("zoom", 1), ("parity", 1), ("bank", 1), ("ctx", 2),
        ("first", 1)]
COL_INFO = [("addr", 6), ("seq", 16), ("ctx", 2), ("bank", 1), ("drop", 1),
            ("overrun", 1), ("quiet", 1)]
JOB = [("kind", 2), ("ch", 5), ("ctx", 2), ("drop", 1), ("no_ref", 1),
       ("overrun", 1), ("col_first", 1), ("col_last", 1), ("col_addr", 6),
       ("col_seq", 16)]
JOB_W = sum(w for _, w in JOB)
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
    """ctx_t [NUM_CTX-1:0], element 0 in the low bits."""
    return ctx_array([ctx_word(**ctx) for ctx in ctxs])


def unpack_beat(word):
    beat = unpack(RD_BEAT, word)
    beat["job"] = unpack(JOB, beat["job"])
    return beat
