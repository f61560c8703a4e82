wtn_pkg.sv
wtn_tables_pkg.sv
wtn_ctrl_if.sv
wtn_gold_if.sv
wtn_prpg_if.sv
wtn_misr_if.sv
wtn_mask_if.sv
wtn_occ_if.sv
wtn_qch_if.sv
wtn_xctl_if.sv
wtn_ate_if.sv
wtn_diag_if.sv
wtn_mbist_if.sv
wtn_sync.sv
wtn_sync_pulse.sv
wtn_sync_handshake.sv
wtn_rst_sync.sv
wtn_clk_gate.sv
wtn_clk_gate_fall.sv
wtn_clk_or.sv
wtn_clk_inv.sv
wtn_clk_mux.sv
wtn_ram_1p.sv
wtn_crc32.sv
wtn_acc_regs.sv
wtn_tap.sv
wtn_sib.sv
wtn_net.sv
wtn_acc.sv
wtn_seq_predict.sv
wtn_seq_cmd.sv
wtn_seq_ate.sv
wtn_seq.sv
wtn_qch.sv
wtn_xctl.sv
wtn_gold.sv
wtn_prpg.sv
wtn_misr.sv
wtn_occ.sv
wtn_dec.sv
wtn_cmp.sv
wtn_ate.sv
wtn_diag.sv
wtn_mbist.sv
wtn_top.sv
