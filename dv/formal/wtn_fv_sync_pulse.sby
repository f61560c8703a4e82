[tasks]
prove: default
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 60
multiclock on

[engines]
prove: abc orpos; pdr
cover: smtbmc yices

[script]
read_slang wtn_sync.sv wtn_sync_pulse.sv wtn_fv_sync_pulse.sv --top wtn_fv_sync_pulse
prep -top wtn_fv_sync_pulse
formalff -clk2ff w:gclk %co:+[CLK] c:* %i
select -assert-none w:gclk %co:+[CLK] c:* %i

[files]
../../rtl/wtn_sync.sv
../../rtl/wtn_sync_pulse.sv
wtn_fv_sync_pulse.sv
