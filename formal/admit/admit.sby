# =============================================================================
# admit.sby : admission prefix, guarantee and progress at four channels
# =============================================================================

[tasks]
guarantee
rules
prefix_ch0 prefix
prefix_ch1 prefix
prefix_ch2 prefix
prefix_ch3 prefix
progress
notkept

[options]
guarantee: mode prove
guarantee: depth 6
rules: mode prove
rules: depth 6
prefix: mode prove
prefix: depth 3
progress: mode prove
progress: depth 4
notkept: mode prove
notkept: depth 6

[engines]
guarantee: smtbmc yices
rules: smtbmc yices
prefix: smtbmc bitwuzla
prefix: smtbmc yices
progress: smtbmc yices
notkept: smtbmc yices

[script]
guarantee: read_slang -DFORMAL -DSYNTHESIS -DADMIT_NO_PREFIX -DADMIT_NO_RULES bk_pkg.sv bk_admit_pkg.sv bk_admit_pick.sv bk_admit_fifo.sv bk_admit_lane.sv bk_admit.sv bk_admit_formal.sv --top bk_admit_formal
rules: read_slang -DFORMAL -DSYNTHESIS -DADMIT_NO_PREFIX bk_pkg.sv bk_admit_pkg.sv bk_admit_pick.sv bk_admit_fifo.sv bk_admit_lane.sv bk_admit.sv bk_admit_formal.sv --top bk_admit_formal
progress: read_slang -DFORMAL -DSYNTHESIS -DADMIT_NO_PREFIX -DADMIT_NO_RULES -DADMIT_PROGRESS bk_pkg.sv bk_admit_pkg.sv bk_admit_pick.sv bk_admit_fifo.sv bk_admit_lane.sv bk_admit.sv bk_admit_formal.sv --top bk_admit_formal
notkept: read_slang -DFORMAL -DSYNTHESIS -DADMIT_NO_PREFIX -DADMIT_NO_RULES -DADMIT_NOTKEPT bk_pkg.sv bk_admit_pkg.sv bk_admit_pick.sv bk_admit_fifo.sv bk_admit_lane.sv bk_admit.sv bk_admit_formal.sv --top bk_admit_formal
prefix_ch0: read_slang -DFORMAL -DSYNTHESIS -DADMIT_NO_GUARANTEE -DADMIT_NO_RULES -G CHECK_MASK=1 bk_pkg.sv bk_admit_pkg.sv bk_admit_pick.sv bk_admit_fifo.sv bk_admit_lane.sv bk_admit.sv bk_admit_formal.sv --top bk_admit_formal
prefix_ch1: read_slang -DFORMAL -DSYNTHESIS -DADMIT_NO_GUARANTEE -DADMIT_NO_RULES -G CHECK_MASK=2 bk_pkg.sv bk_admit_pkg.sv bk_admit_pick.sv bk_admit_fifo.sv bk_admit_lane.sv bk_admit.sv bk_admit_formal.sv --top bk_admit_formal
prefix_ch2: read_slang -DFORMAL -DSYNTHESIS -DADMIT_NO_GUARANTEE -DADMIT_NO_RULES -G CHECK_MASK=4 bk_pkg.sv bk_admit_pkg.sv bk_admit_pick.sv bk_admit_fifo.sv bk_admit_lane.sv bk_admit.sv bk_admit_formal.sv --top bk_admit_formal
prefix_ch3: read_slang -DFORMAL -DSYNTHESIS -DADMIT_NO_GUARANTEE -DADMIT_NO_RULES -G CHECK_MASK=8 bk_pkg.sv bk_admit_pkg.sv bk_admit_pick.sv bk_admit_fifo.sv bk_admit_lane.sv bk_admit.sv bk_admit_formal.sv --top bk_admit_formal
prep -top bk_admit_formal

[files]
rtl/pkg/bk_pkg.sv
rtl/admit/bk_admit_pkg.sv
rtl/admit/bk_admit_pick.sv
rtl/admit/bk_admit_fifo.sv
rtl/admit/bk_admit_lane.sv
rtl/admit/bk_admit.sv
formal/admit/bk_admit_formal.sv
