[tasks]
bmc
cover

[options]
bmc: mode bmc
cover: mode cover
depth 80

[engines]
smtbmc yices

[script]
read_slang wtn_pkg.sv wtn_ctrl_if.sv wtn_gold_if.sv wtn_prpg_if.sv wtn_misr_if.sv wtn_mask_if.sv wtn_occ_if.sv wtn_qch_if.sv wtn_xctl_if.sv wtn_ate_if.sv wtn_diag_if.sv wtn_mbist_if.sv wtn_sync.sv wtn_rst_sync.sv wtn_seq_predict.sv wtn_seq_cmd.sv wtn_seq_ate.sv wtn_seq.sv wtn_qch.sv wtn_xctl.sv wtn_fv_seq_abort.sv --top wtn_fv_seq_abort
prep -top wtn_fv_seq_abort
setundef -undriven -anyseq

[files]
../../rtl/wtn_pkg.sv
../../rtl/wtn_ctrl_if.sv
../../rtl/wtn_gold_if.sv
../../rtl/wtn_prpg_if.sv
../../rtl/wtn_misr_if.sv
../../rtl/wtn_mask_if.sv
../../rtl/wtn_occ_if.sv
../../rtl/wtn_qch_if.sv
../../rtl/wtn_xctl_if.sv
../../rtl/wtn_ate_if.sv
../../rtl/wtn_diag_if.sv
../../rtl/wtn_mbist_if.sv
../../rtl/wtn_sync.sv
../../rtl/wtn_rst_sync.sv
../../rtl/wtn_seq_predict.sv
../../rtl/wtn_seq_cmd.sv
../../rtl/wtn_seq_ate.sv
../../rtl/wtn_seq.sv
../../rtl/wtn_qch.sv
../../rtl/wtn_xctl.sv
wtn_fv_seq_abort.sv
