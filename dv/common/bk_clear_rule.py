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


# The clear pulse reaches ingress and admission one cycle after its write.
PULSE_DELAY = 1


def sampled(t, clear):
    """Whether a host read can sample the counters in cycle t around a clear.

    A read samples in the cycle after its request, and its request never
    shares the cycle of the clearing write, so the cycle after the write is
    never sampled.
    """
    return t != clear + 1
