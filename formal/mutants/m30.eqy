# =============================================================================
# m30.eqy : equivalence of mutant 30 on the crosstalk range clamp
# =============================================================================

[gold]
read_slang -D SYNTHESIS @GOLD@/pkg/bk_pkg.sv @GOLD@/xtalk/bk_xtalk_pkg.sv @GOLD@/xtalk/bk_xtalk_control.sv --top bk_xtalk_control
prep -top bk_xtalk_control

[gate]
read_slang -D SYNTHESIS @GATE@/pkg/bk_pkg.sv @GATE@/xtalk/bk_xtalk_pkg.sv @GATE@/xtalk/bk_xtalk_control.sv --top bk_xtalk_control
prep -top bk_xtalk_control

[strategy sat]
use sat
depth 3
