# =============================================================================
# bk_verdict.py : failure type of a known statistical miss
# =============================================================================


class TargetMiss(AssertionError):
    """A statistical target missed in a run whose every other check passed."""
