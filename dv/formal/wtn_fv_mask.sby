[options]
mode prove
depth 8
multiclock on

[engines]
smtbmc yices

[script]
read_slang wtn_pkg.sv wtn_tables_pkg.sv wtn_ctrl_if.sv wtn_xctl_if.sv wtn_mask_if.sv wtn_misr_if.sv wtn_occ_if.sv wtn_xctl.sv wtn_misr.sv wtn_fv_mask.sv --top wtn_fv_mask
prep -top wtn_fv_mask
formalff -clk2ff w:gclk %co:+[CLK] c:* %i
setundef -undriven -anyseq

[files]
../../rtl/wtn_pkg.sv
../../rtl/wtn_tables_pkg.sv
../../rtl/wtn_ctrl_if.sv
../../rtl/wtn_xctl_if.sv
../../rtl/wtn_mask_if.sv
../../rtl/wtn_misr_if.sv
../../rtl/wtn_occ_if.sv
../../rtl/wtn_xctl.sv
../../rtl/wtn_misr.sv
wtn_fv_mask.sv
