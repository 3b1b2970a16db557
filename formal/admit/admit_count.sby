# =============================================================================
# admit_count.sby : the four counters of an admission lane saturate
# =============================================================================

# FORMAL is left undefined, because the queue lemmas of the lane hold only
# under the engine environment of admit.sby and every lane input is free here.

[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS bk_pkg.sv bk_admit_pkg.sv bk_admit_fifo.sv bk_admit_lane.sv bk_count_fv.sv bk_reset_start_fv.sv bk_admit_lane_count_fv.sv --top bk_admit_lane_count_fv
prep -top bk_admit_lane_count_fv

[files]
rtl/pkg/bk_pkg.sv
rtl/admit/bk_admit_pkg.sv
rtl/admit/bk_admit_fifo.sv
rtl/admit/bk_admit_lane.sv
formal/common/bk_count_fv.sv
formal/common/bk_reset_start_fv.sv
formal/admit/bk_admit_lane_count_fv.sv
