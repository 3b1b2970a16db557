# =============================================================================
# mac_model.py : beat-level model of the folded MAC array
# =============================================================================

from dataclasses import dataclass

A_W      = 16
ACC_W    = 36
SUM_W    = ACC_W + 4
TAG_W    = 16
HALVES   = 2

# mac_ctl_t, most significant first
CTL_FIELDS = [("first", 2), ("last", 2), ("tag", TAG_W)]
CTL_W      = sum(width for _, width in CTL_FIELDS)


# =============================================================================
# Packing
# =============================================================================

def pack_ctl(first, last, tag):
    return (first << (2 + TAG_W)) | (last << TAG_W) | tag


def pack_lanes(values, width):
    """Packed signed array, element 0 in the low bits."""
    word = 0
    mask = (1 << width) - 1
    for value in reversed(list(values)):
        word = (word << width) | (int(value) & mask)
    return word


def signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def unpack_lanes(word, width, count):
    mask = (1 << width) - 1
    return [signed((word >> (width * index)) & mask, width) for index in range(count)]


# =============================================================================
# Beats and results
# =============================================================================

@dataclass
class Beat:
    """One accepted beat of the client port."""
    first: int
    last:  int
    tag:   int
    a:     list
    b:     list


@dataclass
class Result:
    """What a half gives MAC_LAT cycles after the beat with its last bit."""
    half:  int
    tag:   int
    lanes: list
    total: int


class MacModel:
    """Lane accumulators of the array, updated once per accepted beat."""

    def __init__(self, lanes):
        self.lanes = lanes
        self.half_lanes = lanes // 2
        self.acc = [0] * lanes

    def reset(self):
        self.acc = [0] * self.lanes

    def half_of(self, lane):
        return lane // self.half_lanes

    def step(self, beat):
        """Apply one beat, return the results it closes (half 0 first)."""
        for lane in range(self.lanes):
            product = beat.a[lane] * beat.b[lane]
            if beat.first >> self.half_of(lane) & 1:
                self.acc[lane] = product
            else:
                self.acc[lane] += product
        results = []
        for half in range(HALVES):
            if beat.last >> half & 1:
                span = self.acc[half * self.half_lanes:(half + 1) * self.half_lanes]
                results.append(Result(half=half, tag=beat.tag, lanes=list(span),
                                      total=sum(span)))
        return results


# =============================================================================
# Operand shapes of the three uses
# =============================================================================

def beats_per_output(lanes):
    """Beats one 16-tap output takes on a half of the array."""
    return 32 // lanes


def fir_beats(taps, samples, centre, lanes, tag):
    """Beats of one pair of FIR outputs, one output per half.

    taps are the 16 coefficients; samples[half](k) gives the data operand of
    tap k for that half's output. Beat b covers taps b*LANES/2 to
    (b+1)*LANES/2-1, first on beat 0 and last on the final beat.
    """
    half_lanes = lanes // 2
    count = beats_per_output(lanes)
    beats = []
    for index in range(count):
        a, b = [], []
        for half in range(HALVES):
            for lane in range(half_lanes):
                k = index * half_lanes + lane
                a.append(taps[k])
                b.append(samples[half](k))
        beats.append(Beat(first=3 if index == 0 else 0,
                          last=3 if index == count - 1 else 0,
                          tag=tag, a=a, b=b))
    return beats


def matched_filter_reference(taps, resid, pair):
    """Sums of section 6.5 before the rounding shift, for outputs 2j and 2j+1."""
    def e(r):
        return resid[r] if 0 <= r < len(resid) else 0
    return [sum(taps[k] * e(2 * pair + half + k - 7) for k in range(16))
            for half in range(HALVES)]


def block_fir_reference(weights, x, sample):
    """sum over k of w[k] x[i-k], x indexed from -15."""
    return sum(weights[k] * x(sample - k) for k in range(16))
