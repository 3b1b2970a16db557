# =============================================================================
# ingress_count.sby : CNT_ORDER and CNT_PORT of every lane saturate
# =============================================================================

[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang -DFORMAL -DSYNTHESIS bk_pkg.sv bk_ingress_lane.sv bk_ingress_ref.sv bk_ingress.sv bk_count_fv.sv bk_reset_start_fv.sv bk_ingress_count_fv.sv --top bk_ingress_count_fv
prep -top bk_ingress_count_fv

[files]
rtl/pkg/bk_pkg.sv
rtl/ingress/bk_ingress_lane.sv
rtl/ingress/bk_ingress_ref.sv
rtl/ingress/bk_ingress.sv
formal/common/bk_count_fv.sv
formal/common/bk_reset_start_fv.sv
formal/ingress/bk_ingress_count_fv.sv
