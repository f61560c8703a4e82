[tasks]
prove: default
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 24
multiclock on

[engines]
prove: abc orpos; pdr
cover: smtbmc yices

[script]
read_slang wtn_rst_sync.sv wtn_fv_rst_sync.sv --top wtn_fv_rst_sync
prep -top wtn_fv_rst_sync
formalff -clk2ff w:gclk %co:+[CLK] c:* %i
select -assert-none w:gclk %co:+[CLK] c:* %i

[files]
../../rtl/wtn_rst_sync.sv
wtn_fv_rst_sync.sv
