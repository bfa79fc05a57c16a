[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 12

[engines]
smtbmc yices

[script]
read_slang -DSYNTHESIS wh_pkg.sv wh_itlb_port.sv wh_itlb.sv wh_itlb_formal.sv --top wh_itlb_formal
prep -top wh_itlb_formal
memory_map
opt -fast

[files]
../../rtl/wh_pkg.sv
../../rtl/itlb/wh_itlb_port.sv
../../rtl/itlb/wh_itlb.sv
wh_itlb_formal.sv
