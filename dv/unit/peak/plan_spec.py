# =============================================================================
# plan_spec.py : zoom planner, zoom peaks and interpolation terms from the spec
# =============================================================================

from bk_model.peak import passes_threshold

RANGE_BINS = 704
ZOOM_BINS = 32
WINDOWS = 3
WINDOW_SPAN = 32
START_MAX = 5600
ECHOES_MAX = 4
GAIN_COARSE = 128


# =============================================================================
# Zoom planner (datapath 8.5)
# =============================================================================

def plan_windows(echoes, r_lim):
    """Window starts and the set of zoomed range bins for echoes [(r, F, u), ...]."""
    echoes = sorted(echoes)

    # groups in order of range, with the offsets of their first and last echo
    groups = []
    for r, f, u in echoes:
        if r < r_lim:
            continue
        if groups and r <= groups[-1]["first"] + 2:
            groups[-1].update(last=r, u_last=u)
            groups[-1]["strength"] = max(groups[-1]["strength"], f)
        else:
            groups.append({"first": r, "last": r, "strength": f, "u_first": u, "u_last": u})

    # the three strongest, then in order of range
    chosen = sorted(groups, key=lambda g: (-g["strength"], g["first"]))[:WINDOWS]
    chosen.sort(key=lambda g: g["first"])
    wanted = []
    for g in chosen:
        # Python's >> on a negative int is the arithmetic shift >>> of the spec
        middle = 4 * (g["first"] + g["last"]) - 12 + ((g["u_first"] + g["u_last"]) >> 6)
        wanted.append(min(START_MAX, max(8 * r_lim, middle)))

    starts = []
    for j, d in enumerate(wanted):
        if j == 0 or d >= starts[j - 1] + WINDOW_SPAN:
            starts.append(d)
            continue
        middle = (starts[j - 1] + d + WINDOW_SPAN) >> 1
        low = starts[j - 2] + WINDOW_SPAN if j >= 2 else 8 * r_lim
        starts[j - 1] = max(middle - WINDOW_SPAN, low)
        starts.append(starts[j - 1] + WINDOW_SPAN)
    windows = [s for s in starts if s <= START_MAX]

    zoomed = {r for r, _, _ in echoes
              if r >= r_lim and any(s + 4 < 8 * r + 4 < s + 28 for s in windows)}
    return windows, zoomed


# =============================================================================
# Interpolation terms (datapath 8.7)
# =============================================================================

def interp(values, data, index, low, high):
    """p and q of the bin at index with neighbours inside low..high-1 that carry data."""
    left, right = index - 1, index + 1
    if left < low or right >= high or not data[left] or not data[right]:
        return 0, 1
    f0, fl, fr = values[index], values[left], values[right]
    return fr - fl, 2 * f0 - fl - fr


def coarse_interp(mf, nodata, r):
    return interp(mf, [not n for n in nodata], r, 0, RANGE_BINS)


def sub_bin(p, q, gain=GAIN_COARSE):
    """u = floor((2 G |p| + q) / (2 q)), negated for p < 0."""
    u = (2 * gain * abs(p) + q) // (2 * q)
    return -u if p < 0 else u


# =============================================================================
# Zoom detection (datapath 8.6)
# =============================================================================

def zoom_peaks(job, plan):
    """Kept zoom peaks [(w, d, p, q), ...], strongest first, of a zoom job on its plan."""
    ctx = job.ctx
    radius = max(1, ctx.zradius)
    found = []
    for w, (valid, _) in enumerate(plan):
        if not valid:
            continue
        base = ZOOM_BINS * w
        f = job.mf[base:base + ZOOM_BINS]
        data = [not n for n in job.nodata[base:base + ZOOM_BINS]]
        for d in range(1, ZOOM_BINS - 1):
            index = base + d
            if not data[d]:
                continue
            if not passes_threshold(ctx.k, f[d], job.base[index], job.live[index], job.energy,
                                    job.tap_max):
                continue
            before = [j for j in range(max(0, d - radius), d) if data[j]]
            after = [j for j in range(d + 1, min(ZOOM_BINS, d + radius + 1)) if data[j]]
            if all(f[d] > f[j] for j in before) and all(f[d] >= f[j] for j in after):
                found.append((f[d], w, d))
    kept = sorted(found, key=lambda peak: (-peak[0], peak[1], peak[2]))[:ECHOES_MAX]
    result = []
    for _, w, d in kept:
        base = ZOOM_BINS * w
        data = [not n for n in job.nodata[base:base + ZOOM_BINS]]
        p, q = interp(job.mf[base:base + ZOOM_BINS], data, d, 0, ZOOM_BINS)
        result.append((w, d, p, q))
    return result


def zoom_saturated(sat, w, d):
    """Saturated flag of zoom peak d of window w: bin d - 1, d or d + 1 of the window."""
    base = ZOOM_BINS * w
    return int(any(sat[base + j] for j in (d - 1, d, d + 1)))
