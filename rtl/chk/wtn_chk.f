wtn_acc_chk.sv
wtn_gold_chk.sv
wtn_misr_chk.sv
wtn_occ_chk.sv
wtn_prpg_chk.sv
wtn_qch_chk.sv
wtn_seq_chk.sv
wtn_sync_chk.sv
wtn_xctl_chk.sv
