wtn_acc_chk.sv
wtn_ate_chk.sv
wtn_cmp_chk.sv
wtn_dec_chk.sv
wtn_diag_chk.sv
wtn_gold_chk.sv
wtn_misr_chk.sv
wtn_net_chk.sv
wtn_occ_chk.sv
wtn_prpg_chk.sv
wtn_qch_chk.sv
wtn_seq_chk.sv
wtn_sync_chk.sv
wtn_sync_pulse_chk.sv
wtn_tap_chk.sv
wtn_xctl_chk.sv
wtn_mbist_chk.sv
wtn_occ_inv_chk.sv
wtn_qch_inv_chk.sv
wtn_seq_inv_chk.sv
wtn_mask_inv_chk.sv
wtn_cover.sv
