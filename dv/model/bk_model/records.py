# =============================================================================
# records.py : header and echo beat encoding
# =============================================================================

from dataclasses import dataclass

BEAT_ECHO   = 0b01
BEAT_HEADER = 0b10
RANGE_W     = 19
COUNT_MAX   = 128


@dataclass(frozen=True)
class Header:
    """Header beat fields."""
    column:   int
    count:    int
    sequence: int
    overrun:  bool = False
    no_ref:   bool = False


@dataclass(frozen=True)
class Echo:
    """Echo beat fields; range in 1/16 TDC LSB from the start of range bin 0."""
    channel:     int
    index:       int
    range:       int
    intensity:   int
    confidence:  int
    saturated:   bool = False
    coarse_only: bool = True
    no_ref:      bool = False
    double_talk: bool = False


def encode_header(header):
    """64-bit header beat."""
    return ((BEAT_HEADER << 62)
            | ((header.column & 0x3F) << 56)
            | ((header.count & 0xFF) << 48)
            | ((header.sequence & 0xFFFF) << 32)
            | (int(bool(header.overrun)) << 1)
            | int(bool(header.no_ref)))


def encode_echo(echo):
    """64-bit echo beat."""
    return ((BEAT_ECHO << 62)
            | ((echo.channel & 0x1F) << 57)
            | ((echo.index & 0x3) << 55)
            | (int(bool(echo.double_talk)) << 54)
            | (int(bool(echo.no_ref)) << 53)
            | (int(bool(echo.saturated)) << 52)
            | (int(bool(echo.coarse_only)) << 51)
            | ((echo.range & ((1 << RANGE_W) - 1)) << 32)
            | ((echo.intensity & 0xFFFF) << 16)
            | ((echo.confidence & 0xFF) << 8))


def beat_kind(beat):
    return (beat >> 62) & 0x3


def decode_header(beat):
    """Header fields of a header beat; raises ValueError on a bad kind or reserved bits."""
    if beat_kind(beat) != BEAT_HEADER:
        raise ValueError(f"not a header beat: {beat:#018x}")
    if (beat >> 2) & ((1 << 30) - 1):
        raise ValueError(f"header reserved bits set: {beat:#018x}")
    return Header(column=(beat >> 56) & 0x3F,
                  count=(beat >> 48) & 0xFF,
                  sequence=(beat >> 32) & 0xFFFF,
                  overrun=bool((beat >> 1) & 1),
                  no_ref=bool(beat & 1))


def decode_echo(beat):
    """Echo fields of an echo beat; raises ValueError on a bad kind or reserved bits."""
    if beat_kind(beat) != BEAT_ECHO:
        raise ValueError(f"not an echo beat: {beat:#018x}")
    if beat & 0xFF:
        raise ValueError(f"echo reserved bits set: {beat:#018x}")
    raw_range = (beat >> 32) & ((1 << RANGE_W) - 1)
    if raw_range >> (RANGE_W - 1):
        raw_range -= 1 << RANGE_W
    return Echo(channel=(beat >> 57) & 0x1F,
                index=(beat >> 55) & 0x3,
                range=raw_range,
                intensity=(beat >> 16) & 0xFFFF,
                confidence=(beat >> 8) & 0xFF,
                saturated=bool((beat >> 52) & 1),
                coarse_only=bool((beat >> 51) & 1),
                no_ref=bool((beat >> 53) & 1),
                double_talk=bool((beat >> 54) & 1))


def column_beats(col_info, no_ref, per_channel_echoes):
    """Beats of one column in stream order.

    col_info needs addr, seq and overrun (attributes or dict keys).
    per_channel_echoes maps channel to its echoes (peak.PeakEcho or Echo,
    already in order of range); channels are emitted in increasing order.
    """
    get = (lambda name: col_info[name]) if isinstance(col_info, dict) else \
          (lambda name: getattr(col_info, name))
    echoes = []
    for ch in sorted(per_channel_echoes):
        for index, echo in enumerate(per_channel_echoes[ch]):
            echoes.append(Echo(channel=ch, index=index, range=echo.range,
                               intensity=echo.intensity,
                               confidence=echo.confidence,
                               saturated=echo.saturated,
                               coarse_only=echo.coarse_only,
                               no_ref=bool(no_ref),
                               double_talk=bool(getattr(echo, "double_talk", False))))
    header = Header(column=get("addr"), count=len(echoes), sequence=get("seq"),
                    overrun=bool(get("overrun")), no_ref=bool(no_ref))
    return [encode_header(header)] + [encode_echo(echo) for echo in echoes]


def split_columns(beats):
    """Split received (tdata, tlast) pairs into columns of beats.

    Returns (columns, errors). A column must start with a header, hold
    exactly its count of echo beats and carry tlast on its final beat only.
    """
    columns, errors, current = [], [], []
    for position, (data, last) in enumerate(beats):
        current.append(data)
        if last:
            errors.extend(f"beat {position}: {text}" for text in check_column(current))
            columns.append(current)
            current = []
    if current:
        errors.append(f"{len(current)} beats after the last tlast")
        columns.append(current)
    return columns, errors


def check_column(beats):
    """Structural errors of one column of beats."""
    errors = []
    try:
        header = decode_header(beats[0])
    except ValueError as error:
        return [str(error)]
    if header.count != len(beats) - 1:
        errors.append(f"header count {header.count}, {len(beats) - 1} echo beats")
    previous = None
    for beat in beats[1:]:
        try:
            echo = decode_echo(beat)
        except ValueError as error:
            errors.append(str(error))
            continue
        if echo.no_ref != header.no_ref:
            errors.append(f"echo no_ref {echo.no_ref} differs from the header")
        key = (echo.channel, echo.index)
        if previous is not None and echo.channel == previous[0]:
            expect = previous[1] + 1
        else:
            expect = 0
        if (previous is not None and echo.channel < previous[0]) or echo.index != expect:
            errors.append(f"echo (channel, index) {key} after {previous}")
        previous = key
    return errors
