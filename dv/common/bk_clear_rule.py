# =============================================================================
# bk_clear_rule.py : counter reads expected around CNT_CLEAR
# =============================================================================


def cleared_trace(baseline, clear):
    """Counter reads after a clear in cycle clear, from the reads of a run without it.

    A clear wipes every increment whose first read sample falls in the cycle
    after it or earlier, and keeps the later ones, so a read sampled in
    cycle t after the clear shows the count of t less the count of clear + 1.
    """
    wiped = baseline[clear + 1]
    return [values if t <= clear else tuple(v - w for v, w in zip(values, wiped))
            for t, values in enumerate(baseline)]
