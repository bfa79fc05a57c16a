[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 8
cover: mode cover
cover: depth 12

[engines]
smtbmc yices

[script]
read_slang -DSYNTHESIS wh_pkg.sv wh_icache_prefetch.sv wh_icache_prefetch_formal.sv --top wh_icache_prefetch_formal
prep -top wh_icache_prefetch_formal

[files]
../../rtl/wh_pkg.sv
../../rtl/icache/wh_icache_prefetch.sv
wh_icache_prefetch_formal.sv
