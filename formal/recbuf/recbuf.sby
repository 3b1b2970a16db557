# =============================================================================
# recbuf.sby : whole columns leave the record buffer, unbounded at 3 echoes
# =============================================================================

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 14

[engines]
smtbmc yices

[script]
read_slang -DFORMAL -DSYNTHESIS bk_pkg.sv bk_ram_2p_fv.sv bk_rec_buf.sv bk_rec_buf_formal.sv --top bk_rec_buf_formal
prep -top bk_rec_buf_formal

[files]
rtl/pkg/bk_pkg.sv
formal/recbuf/bk_ram_2p_fv.sv
rtl/host/bk_rec_buf.sv
formal/recbuf/bk_rec_buf_formal.sv
