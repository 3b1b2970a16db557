# =============================================================================
# schedule.py : column addresses and held boundaries of a run
# =============================================================================

from .config import NUM_CH, pass_min

MAC_LANES_FULL = 32


def next_address(previous, columns):
    """Address of a newly bound column (datapath specification, section 2.2).

    previous is the address of the run's previous column, or None for the
    first column after an enable. columns is the column count of the
    context that the new column is bound to.
    """
    if previous is None:
        return 0
    step = previous + 1
    return step if step < columns else 0


def boundary_may_hold(pass_shots, num_ch=NUM_CH, mac_lanes=MAC_LANES_FULL):
    """Whether the specification leaves open a hold of the boundary after a period.

    pass_shots lists the shot count of every pass that the period fired,
    empty for the boundary that starts a run. The boundary waits for the DSP
    work of the period before this one, which runs while this one fires.
    With 32 MAC lanes and every pass at least PASS_MIN shots long the period
    lasts at least W, so no boundary is held (interface specification,
    section 7.1). A run starts from idle with both banks cleared, so its
    first boundary is never held either. With fewer lanes W is not
    known to cover the work, and a hold depends on DSP timing that the model
    does not carry.
    """
    if not pass_shots:
        return False
    if mac_lanes < MAC_LANES_FULL:
        return True
    return min(pass_shots) < pass_min(num_ch)
