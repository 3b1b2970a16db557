# =============================================================================
# bk_top_fields.py : packed field layouts of the monitor taps
# =============================================================================

# Field lists are most significant first, as in the package structs.

SHOT_FIELDS = [("live", 1), ("zoom", 1), ("parity", 1), ("bank", 1),
               ("ctx", 2), ("first", 1)]

COL_REF_FIELDS = [("valid", 1), ("addr", 6), ("seq", 16), ("ctx", 2), ("drop", 1),
                  ("overrun", 1)]

COL_INFO_FIELDS = [("bank", 1), ("coarse", 27), ("zoom", 27)]

OFFER_FIELDS = [("bin", 10), ("parity", 1), ("bank", 1)]

HUPD_FIELDS = [("bank", 1), ("ch", 4), ("bin", 10)]

JOB_FIELDS = [("kind", 2), ("ch", 5), ("ctx", 2), ("drop", 1), ("no_ref", 1),
              ("overrun", 1), ("col_first", 1), ("col_last", 1),
              ("per_last", 1), ("bank", 1), ("col_addr", 6), ("col_seq", 16)]

RD_BEAT_FIELDS = [("job", 38), ("seg", 2), ("pair", 9), ("hist1", 12),
                  ("hist0", 12), ("trunc1", 12), ("trunc0", 12), ("last", 1)]

ZWIN_FIELDS = [("valid", 1), ("start", 13)]
ZOOM_WINDOWS = 3

JOB_REF    = 0
JOB_COARSE = 1
JOB_ZOOM   = 2

REC_START    = 0
REC_ECHO     = 1
REC_END      = 2
REC_END_DROP = 3

SEG_SPAN_ENTRY = 0
SEG_GATE_ENTRY = 1
SEG_BINS       = 2
SEG_ZENTRY     = 3

TR_SPAN_BASE = 864
TR_GATE_BASE = 896
TR_ZENTRY_BASE = 928
EV_ZOOM_BASE = 768


def col_info(value):
    """col_info_t with its two column references unpacked."""
    info = unpack(value, COL_INFO_FIELDS)
    for name in ("coarse", "zoom"):
        info[name] = unpack(info[name], COL_REF_FIELDS)
    return info


def width(fields):
    return sum(bits for _, bits in fields)


def unpack(value, fields):
    """Dict of named fields of a packed struct value."""
    result = {}
    position = width(fields)
    for name, bits in fields:
        position -= bits
        result[name] = (value >> position) & ((1 << bits) - 1)
    return result


def unpack_array(value, fields, count):
    """List of packed structs, element 0 in the least significant bits."""
    bits = width(fields)
    mask = (1 << bits) - 1
    return [unpack((value >> (bits * index)) & mask, fields) for index in range(count)]


def plan_windows(value):
    """zplan_t as (valid, start) pairs, window 0 first."""
    windows = unpack_array(value, ZWIN_FIELDS, ZOOM_WINDOWS)
    return [(bool(window["valid"]), window["start"]) for window in windows]


def plan_array(value, count):
    """zplan_t [count-1:0] as one list of windows per channel, channel 0 first."""
    bits = width(ZWIN_FIELDS) * ZOOM_WINDOWS
    mask = (1 << bits) - 1
    return [plan_windows((value >> (bits * ch)) & mask) for ch in range(count)]
