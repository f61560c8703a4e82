[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 75

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang wtn_pkg.sv wtn_ctrl_if.sv wtn_qch_if.sv wtn_xctl_if.sv wtn_mask_if.sv wtn_sync.sv wtn_rst_sync.sv wtn_qch.sv wtn_xctl.sv wtn_fv_qch.sv --top wtn_fv_qch
prep -top wtn_fv_qch
setundef -undriven -anyseq

[files]
../../rtl/wtn_pkg.sv
../../rtl/wtn_ctrl_if.sv
../../rtl/wtn_qch_if.sv
../../rtl/wtn_xctl_if.sv
../../rtl/wtn_mask_if.sv
../../rtl/wtn_sync.sv
../../rtl/wtn_rst_sync.sv
../../rtl/wtn_qch.sv
../../rtl/wtn_xctl.sv
wtn_fv_qch.sv
