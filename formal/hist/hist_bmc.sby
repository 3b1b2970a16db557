# =============================================================================
# hist_bmc.sby : bounded check that forwarding loses no update
# =============================================================================

# bk_hist_rmw at 4 words per bank with 2-bit bins, depth 25

[options]
mode bmc
depth 25

[engines]
abc bmc3

[script]
read_slang -DSYNTHESIS -DFORMAL -G DEPTH=4 bk_pkg.sv bk_ram_2p.sv bk_hist_rmw.sv bk_hist_fv.sv --top bk_hist_fv
prep -top bk_hist_fv
memory_map
opt -fast

[files]
rtl/pkg/bk_pkg.sv
rtl/common/bk_ram_2p.sv
rtl/hist/bk_hist_rmw.sv
formal/hist/bk_hist_fv.sv
