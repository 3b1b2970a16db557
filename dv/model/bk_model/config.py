# =============================================================================
# config.py : column context and register map
# =============================================================================

from dataclasses import dataclass, field, replace

# =============================================================================
# Geometry
# =============================================================================

NUM_CH         = 32
COARSE_BINS    = 768
PRE_BINS       = 64
RANGE_BINS     = 704
ENTRY_SLOTS    = 32
REF_BINS       = 64
COUNT_MAX      = 4095
CAP            = 16
FIFO_DEPTH     = 8
SLOTS_PER_SHOT = 112
LAMBDA_FRAC    = 11
SPAN_LSB       = COARSE_BINS * 16

# =============================================================================
# Register map (byte addresses)
# =============================================================================

REG_ID          = 0x000
REG_CTRL        = 0x004
REG_STATUS      = 0x008
REG_IRQ_RAW     = 0x00C
REG_IRQ_EN      = 0x010
REG_IRQ_STATUS  = 0x014
REG_DITHER      = 0x018
REG_LASER_IDLE  = 0x020
REG_OVERRUNS    = 0x024
REG_COL_DROPS   = 0x028
REG_COL_DONE    = 0x02C
REG_CNT_SEL     = 0x030
REG_CNT_OFFERED = 0x034
REG_CNT_ACCEPT  = 0x038
REG_CNT_TRUNC   = 0x03C
REG_CNT_NOTKEPT = 0x040
REG_CNT_ORDER   = 0x044
REG_CNT_PORT    = 0x048
REG_CNT_CLEAR   = 0x04C
REG_XT_CAL      = 0x050
REG_XT_WSEL     = 0x054
REG_XT_WDATA    = 0x058
REG_REC_ERRS    = 0x05C
REG_PASS_MIN    = 0x060

REG_SHOTS       = 0x100
REG_COLUMNS     = 0x104
REG_ADMIT       = 0x108
REG_TIMING      = 0x10C
REG_REF         = 0x110
REG_AMBIENT     = 0x114
REG_PEAK        = 0x118
REG_CHAN_EN     = 0x11C
REG_XT_CTRL     = 0x120
REG_XT_STEP     = 0x124
REG_XT_ALIGN    = 0x128
REG_TMPL_COARSE = 0x140
REG_TMPL_ZOOM   = 0x160
REG_WALK        = 0x180
REG_CHAN_BASE   = 0x200
REG_CHAN_SKEW   = 0x000
REG_CHAN_GATE   = 0x004

ID_VALUE        = 0x424B0100

CTRL_ENABLE = 0
CTRL_STOP   = 1
CTRL_ABORT  = 2
CTRL_COMMIT = 3
CTRL_CAL    = 4

IRQ_COL_READY  = 0
IRQ_COL_DROP   = 1
IRQ_OVERRUN    = 2
IRQ_STOPPED    = 3
IRQ_PORT_ERR   = 4
IRQ_COMMIT     = 5
IRQ_REC_ERR    = 6
IRQ_CAL_DONE   = 7
IRQ_COMMIT_ERR = 8

# template and canceller geometry
TAPS         = 16
TAP_CENTER   = 7
XT_R_MAX     = 32
XT_CAL_RESET = 16
XT_MU_MAX    = 0xFFF0

TMPL_COARSE_RESET = (0,) * 6 + (0x2000, 0x4000, 0x2000) + (0,) * 7
TMPL_ZOOM_RESET   = (0,) * 5 + (0x2000, 0x4000, 0x4000, 0x4000, 0x2000) + (0,) * 6

# walk table and zoom suppression
WALK_ENTRIES  = 16
ZRADIUS_RESET = 4


def reg_skew(ch):
    """Byte address of CHn_SKEW."""
    return REG_CHAN_BASE + 8 * ch + REG_CHAN_SKEW


def reg_tmpl(base, pair):
    """Byte address of template word n (taps 2n and 2n + 1)."""
    return base + 4 * pair


def tmpl_words(taps):
    """Eight template register words from 16 signed taps."""
    return [(taps[2 * n] & 0xFFFF) | ((taps[2 * n + 1] & 0xFFFF) << 16) for n in range(TAPS // 2)]


def reg_walk(pair):
    """Byte address of WALK word n (entries 2n and 2n + 1)."""
    return REG_WALK + 4 * pair


def _signed16(value):
    value &= 0xFFFF
    return value - 0x10000 if value & 0x8000 else value


def reg_gate(ch):
    """Byte address of CHn_GATE."""
    return REG_CHAN_BASE + 8 * ch + REG_CHAN_GATE


# shadow register reset values
SHADOW_RESET = {
    REG_SHOTS:   (128 << 16) | 128,
    REG_COLUMNS: 1,
    REG_ADMIT:   (1 << 8) | 4,
    REG_TIMING:  (512 << 16) | 512,
    REG_REF:     (1 << 31) | (4 << 16) | 768,
    REG_AMBIENT: (8 << 16) | (0 << 8) | 6,
    REG_PEAK:    (ZRADIUS_RESET << 12) | (2 << 8) | 0x50,
    REG_CHAN_EN: 0xFFFFFFFF,
    REG_XT_CTRL: (0x08 << 24) | (4 << 16) | (1 << 8) | 32,
    REG_XT_STEP: (0x0100 << 16) | 0x2000,
    REG_XT_ALIGN: 32,
}
SHADOW_RESET.update({reg_tmpl(REG_TMPL_COARSE, n): word
                     for n, word in enumerate(tmpl_words(TMPL_COARSE_RESET))})
SHADOW_RESET.update({reg_tmpl(REG_TMPL_ZOOM, n): word
                     for n, word in enumerate(tmpl_words(TMPL_ZOOM_RESET))})
SHADOW_RESET.update({reg_walk(n): 0 for n in range(WALK_ENTRIES // 2)})
SHADOW_RESET.update({reg_skew(ch): 0 for ch in range(NUM_CH)})
SHADOW_RESET.update({reg_gate(ch): (RANGE_BINS - 1) << 16 for ch in range(NUM_CH)})


# =============================================================================
# Minimum pass length
# =============================================================================

RATE_SHOT_CYCLES = 224


def dsp_work(num_ch=NUM_CH):
    """Worst-case DSP cycles W of one period, margin included."""
    return 512 * num_ch + 32 * max(num_ch, 26) + 1365


def pass_min(num_ch=NUM_CH):
    """Least shot count of a pass that a commit accepts, ceil(W / 224)."""
    return -(-dsp_work(num_ch) // RATE_SHOT_CYCLES)


def commit_accepted(regs, num_ch=NUM_CH):
    """True when a commit of the shadow values regs is applied, False when refused."""
    return Context.from_registers(regs, num_ch).legal


def _field(value, low, width):
    return (value >> low) & ((1 << width) - 1)


def _clamp(value, low, high):
    return max(low, min(high, value))


# =============================================================================
# Context
# =============================================================================

@dataclass
class ChanCfg:
    """Per-channel context fields (chan_cfg_t)."""
    skew:       int = 0
    gate_start: int = 0
    gate_end:   int = 703
    enable:     bool = True
    offset:     int = 0


@dataclass
class Context:
    """One committed column context (ctx_t), values after the commit clamps."""
    chan:         list = field(default_factory=lambda: [ChanCfg() for _ in range(NUM_CH)])
    shots_coarse: int = 128
    shots_zoom:   int = 128
    columns:      int = 1
    g:            int = 4
    quantum:      int = 1
    hist_start:   int = 512
    dead_time:    int = 512
    ref_start:    int = 768
    ref_min:      int = 4
    ref_enable:   bool = True
    pre_len_log2: int = 6
    guard:        int = 0
    live_floor:   int = 8
    k:            int = 0x50
    radius:       int = 2
    zradius:      int = ZRADIUS_RESET
    walk:         tuple = (0,) * WALK_ENTRIES
    tmpl_coarse:  tuple = TMPL_COARSE_RESET
    tmpl_zoom:    tuple = TMPL_ZOOM_RESET
    xt_range:     int = 32
    xt_adapt:     bool = True
    xt_hold:      int = 4
    xt_dt_gain:   int = 0x08
    xt_mu:        int = 0x2000
    xt_eps:       int = 0x0100
    xt_align:     int = 32
    num_ch:       int = NUM_CH

    # -------------------------------------------------------------------------
    @classmethod
    def reset(cls, num_ch=NUM_CH):
        """Context in use after reset (the shadow reset values)."""
        return cls.from_registers({}, num_ch=num_ch)

    @classmethod
    def from_registers(cls, regs, num_ch=NUM_CH):
        """Context committed from shadow values.

        regs maps byte address to the 32-bit value as written; addresses not
        given take their reset value. The clamps of the shadow register table
        are applied here, as the commit applies them.
        """
        values = dict(SHADOW_RESET)
        values.update({address: value & 0xFFFFFFFF for address, value in regs.items()})

        shots   = values[REG_SHOTS]
        admit   = values[REG_ADMIT]
        timing  = values[REG_TIMING]
        ref     = values[REG_REF]
        ambient = values[REG_AMBIENT]
        peak    = values[REG_PEAK]
        enables = values[REG_CHAN_EN]
        xt_ctrl = values[REG_XT_CTRL]
        xt_step = values[REG_XT_STEP]

        def taps(base):
            words = [values[reg_tmpl(base, n)] for n in range(TAPS // 2)]
            return tuple(_signed16(word >> (16 * (tap & 1))) for word in words for tap in range(2))

        walk_words = [values[reg_walk(n)] for n in range(WALK_ENTRIES // 2)]
        walk = tuple(_signed16(word >> (16 * half)) for word in walk_words for half in range(2))

        pre_len_log2 = min(_field(ambient, 0, 3), 6)
        chan = []
        for ch in range(NUM_CH):
            skew = values[reg_skew(ch)]
            gate = values[reg_gate(ch)]
            chan.append(ChanCfg(
                skew=_field(skew, 0, 10),
                gate_start=min(_field(gate, 0, 10), RANGE_BINS - 1),
                gate_end=min(_field(gate, 16, 10), RANGE_BINS - 1),
                enable=bool((enables >> ch) & 1) and ch < num_ch,
                offset=_signed16(skew >> 16),
            ))

        return cls(
            chan=chan,
            shots_coarse=max(_field(shots, 0, 12), 1),
            shots_zoom=max(_field(shots, 16, 12), 1),
            columns=_clamp(_field(values[REG_COLUMNS], 0, 7), 1, 64),
            g=min(_field(admit, 0, 3), 4),
            quantum=max(_field(admit, 8, 4), 1),
            hist_start=max(_field(timing, 0, 10), min(_field(timing, 16, 10), 512)),
            dead_time=min(_field(timing, 16, 10), 512),
            ref_start=_field(ref, 0, 14),
            ref_min=_field(ref, 16, 12),
            ref_enable=bool((ref >> 31) & 1),
            pre_len_log2=pre_len_log2,
            guard=min(_field(ambient, 8, 6), 64 - (1 << pre_len_log2)),
            live_floor=_field(ambient, 16, 12),
            k=_field(peak, 0, 8),
            radius=max(_field(peak, 8, 4), 1),
            zradius=max(_field(peak, 12, 4), 1),
            walk=walk,
            tmpl_coarse=taps(REG_TMPL_COARSE),
            tmpl_zoom=taps(REG_TMPL_ZOOM),
            xt_range=min(_field(xt_ctrl, 0, 6), XT_R_MAX),
            xt_adapt=bool((xt_ctrl >> 8) & 1),
            xt_hold=_field(xt_ctrl, 16, 4),
            xt_dt_gain=_field(xt_ctrl, 24, 8),
            xt_mu=_clamp(_field(xt_step, 0, 16), 1, XT_MU_MAX),
            xt_eps=max(_field(xt_step, 16, 16), 1),
            xt_align=_field(values[REG_XT_ALIGN], 0, 6),
            num_ch=num_ch,
        )

    # -------------------------------------------------------------------------
    @property
    def legal(self):
        """Both passes at or above PASS_MIN, so a commit of this context is taken."""
        least = pass_min(self.num_ch)
        return self.shots_coarse >= least and self.shots_zoom >= least

    @property
    def eng_ch(self):
        """Channels per histogram engine."""
        return self.num_ch // 2

    @property
    def pool(self):
        """Pool slots per engine and shot, 112 - ENG_CH * G."""
        return SLOTS_PER_SHOT - self.eng_ch * self.g

    @property
    def pre_len(self):
        """Pre-pulse gate length P in bins."""
        return 1 << self.pre_len_log2

    @property
    def dead_bins(self):
        """Dbin = D >> 4."""
        return self.dead_time >> 4

    @property
    def dead_window(self):
        """W = max(0, Dbin - 1), bins of the dead-time sum S."""
        return max(0, self.dead_bins - 1)

    @property
    def xt_bins(self):
        """R = min(xt_range, 32), range bins covered by the canceller."""
        return min(self.xt_range, XT_R_MAX)

    def gate_region(self, ch):
        """Event-layout start bin of the gate region, or None if it does not exist."""
        cfg = self.chan[ch]
        if cfg.gate_start > 0 and cfg.gate_end >= cfg.gate_start:
            return PRE_BINS + cfg.gate_start
        return None

    def in_gate(self, ch, coarse_bin):
        """True for a pre-pulse bin or a range bin inside the channel's gate."""
        if coarse_bin < PRE_BINS:
            return True
        cfg = self.chan[ch]
        return PRE_BINS + cfg.gate_start <= coarse_bin <= PRE_BINS + cfg.gate_end

    def copy(self, **changes):
        """Copy with fields replaced; the channel list is copied too."""
        fresh = replace(self, chan=[replace(c) for c in self.chan])
        for name, value in changes.items():
            setattr(fresh, name, value)
        return fresh
