[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 8

[engines]
smtbmc yices

[script]
prove: read_slang -DSYNTHESIS wh_pkg.sv wh_recovery.sv wh_recovery_formal.sv --top wh_recovery_formal
cover: read_slang -DSYNTHESIS wh_pkg.sv wh_recovery.sv wh_recovery_formal.sv --top wh_recovery_formal
prep -top wh_recovery_formal

[files]
../../rtl/wh_pkg.sv
../../rtl/recovery/wh_recovery.sv
wh_recovery_formal.sv
