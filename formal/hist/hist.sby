# =============================================================================
# hist.sby : unbounded proof that forwarding loses no update
# =============================================================================

# bk_hist_rmw at 2 words per bank with 2-bit bins

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DSYNTHESIS -DFORMAL -G DEPTH=2 bk_pkg.sv bk_ram_2p.sv bk_hist_rmw.sv bk_hist_fv.sv --top bk_hist_fv
prep -top bk_hist_fv
memory_map
opt -fast

[files]
rtl/pkg/bk_pkg.sv
rtl/common/bk_ram_2p.sv
rtl/hist/bk_hist_rmw.sv
formal/hist/bk_hist_fv.sv
