[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 6
cover: mode cover
cover: depth 16

[engines]
smtbmc yices

[script]
read_slang -DSYNTHESIS wh_icache_mshr.sv wh_icache_mshr_formal.sv --top wh_icache_mshr_formal
prep -top wh_icache_mshr_formal

[files]
../../rtl/icache/wh_icache_mshr.sv
wh_icache_mshr_formal.sv
