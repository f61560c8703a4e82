dv/cut/cut_pkg.sv
dv/cut/cut_tp_pkg.sv
dv/cut/cut_scan_group.sv
dv/cut/cut_test_points.sv
dv/cut/cut_cell.sv
dv/cut/cut_delay.sv
dv/cut/cut_probe.sv
dv/cut/cut_input.sv
dv/cut/cut_ram_model.sv
dv/cut/cut_ram.sv
dv/cut/cut_output.sv
dv/cut/cut_top.sv
