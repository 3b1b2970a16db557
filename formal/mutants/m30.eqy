# Equivalence of mutant row 30 of dv/mutants/mutants.tsv: the clamp of the
# crosstalk range reads "> R_MAX" or ">= R_MAX", which select the same value.
# scripts/mutants.py fills in the original and the mutated rtl/ folders.
# The canceller's submodules are read as black boxes, which the line does
# not reach.

[gold]
read_slang -D SYNTHESIS --blackboxed-module bk_xtalk_stream --blackboxed-module bk_xtalk_norm --blackboxed-module bk_xtalk_issue --blackboxed-module bk_xtalk_batch --blackboxed-module bk_xtalk_wstore --blackboxed-module bk_ram_2p @GOLD@/pkg/bk_pkg.sv @GOLD@/mac/bk_mac_pkg.sv @GOLD@/xtalk/bk_xtalk_pkg.sv @GOLD@/common/bk_ram_2p.sv @GOLD@/common/bk_skid.sv @GOLD@/xtalk/bk_xtalk_stream.sv @GOLD@/xtalk/bk_xtalk_norm.sv @GOLD@/xtalk/bk_xtalk_issue.sv @GOLD@/xtalk/bk_xtalk_batch.sv @GOLD@/xtalk/bk_xtalk_wstore.sv @GOLD@/xtalk/bk_xtalk.sv --top bk_xtalk
prep -top bk_xtalk

[gate]
read_slang -D SYNTHESIS --blackboxed-module bk_xtalk_stream --blackboxed-module bk_xtalk_norm --blackboxed-module bk_xtalk_issue --blackboxed-module bk_xtalk_batch --blackboxed-module bk_xtalk_wstore --blackboxed-module bk_ram_2p @GATE@/pkg/bk_pkg.sv @GATE@/mac/bk_mac_pkg.sv @GATE@/xtalk/bk_xtalk_pkg.sv @GATE@/common/bk_ram_2p.sv @GATE@/common/bk_skid.sv @GATE@/xtalk/bk_xtalk_stream.sv @GATE@/xtalk/bk_xtalk_norm.sv @GATE@/xtalk/bk_xtalk_issue.sv @GATE@/xtalk/bk_xtalk_batch.sv @GATE@/xtalk/bk_xtalk_wstore.sv @GATE@/xtalk/bk_xtalk.sv --top bk_xtalk
prep -top bk_xtalk

[strategy sat]
use sat
depth 3
