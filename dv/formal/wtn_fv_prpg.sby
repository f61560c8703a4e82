[tasks]
prove: default
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 4

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang wtn_pkg.sv wtn_tables_pkg.sv wtn_prpg_if.sv wtn_prpg.sv wtn_fv_prpg.sv --top wtn_fv_prpg
prep -top wtn_fv_prpg

[files]
../../rtl/wtn_pkg.sv
../../rtl/wtn_tables_pkg.sv
../../rtl/wtn_prpg_if.sv
../../rtl/wtn_prpg.sv
wtn_fv_prpg.sv
