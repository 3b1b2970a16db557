# Equivalence of mutant row 30 of dv/mutants/mutants.tsv: the clamp of the
# crosstalk range reads "> R_MAX" or ">= R_MAX", which select the same value.
# scripts/mutants.py fills in the original and the mutated rtl/ folders.
# The line sits in the canceller's column control, which is proved alone.

[gold]
read_slang -D SYNTHESIS @GOLD@/pkg/bk_pkg.sv @GOLD@/xtalk/bk_xtalk_pkg.sv @GOLD@/xtalk/bk_xtalk_control.sv --top bk_xtalk_control
prep -top bk_xtalk_control

[gate]
read_slang -D SYNTHESIS @GATE@/pkg/bk_pkg.sv @GATE@/xtalk/bk_xtalk_pkg.sv @GATE@/xtalk/bk_xtalk_control.sv --top bk_xtalk_control
prep -top bk_xtalk_control

[strategy sat]
use sat
depth 3
