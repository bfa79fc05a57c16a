[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 8
cover: mode cover
cover: depth 16

[engines]
smtbmc yices

[script]
read_slang -DSYNTHESIS wh_pkg.sv wh_uop_queue.sv wh_uop_queue_formal.sv --top wh_uop_queue_formal
prep -top wh_uop_queue_formal

[files]
../../rtl/wh_pkg.sv
../../rtl/uopq/wh_uop_queue.sv
wh_uop_queue_formal.sv
