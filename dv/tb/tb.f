+define+WTN_TB_MEM
-f dv/cut/cut.f
+incdir+dv/tb
+incdir+dv/tests/top
dv/tb/wtn_tb_pkg.sv
dv/tb/wtn_tb_mem.sv
dv/tb/wtn_tb_jtag_pkg.sv
dv/tb/wtn_tb_apb_master.sv
dv/tb/wtn_tb_otp.sv
dv/tb/wtn_tb_qch_device.sv
dv/tb/wtn_tb_apb_chk.sv
dv/tb/wtn_tb_qch_chk.sv
dv/tb/wtn_tb_monitor.sv
dv/tb/wtn_tb_jtag.sv
dv/tb/wtn_tb_ate.sv
dv/tb/wtn_tb_top.sv
