[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 12
cover: mode cover
cover: depth 16

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
read_slang -DSYNTHESIS wh_pkg.sv wh_ram_1rw.sv wh_ram_1r1w.sv wh_ftq_meta.sv wh_ftq_pd_merge.sv wh_ftq.sv wh_ftq_formal.sv --top wh_ftq_formal
prep -top wh_ftq_formal

[files]
../../rtl/wh_pkg.sv
../../rtl/common/wh_ram_1rw.sv
../../rtl/common/wh_ram_1r1w.sv
../../rtl/ftq/wh_ftq_meta.sv
../../rtl/ftq/wh_ftq_pd_merge.sv
../../rtl/ftq/wh_ftq.sv
wh_ftq_formal.sv
