# run from the repository root with the writer after it:
# yosys -p 'script dv/model/synth_cut_scan.ys; write_verilog -noattr -noexpr build/cut/cut_scan.v'
read_slang -f dv/cut/cut.f dv/cut/cut_scan.sv --top cut_scan
synth:
hierarchy -top cut_scan
proc
flatten
setattr -set keep 1 w:u_top.group_q

# As for the capture netlist, enable extraction is left out, so every scan
# flop keeps its own multiplexer between dom_se and the functional data.
setattr -set keep 1 t:$dff
opt -nodffe -nosdff
memory
opt -nodffe -nosdff
techmap
opt -fast -nodffe -nosdff
abc -g AND,NAND,OR,NOR,XOR,XNOR,MUX
opt_clean
stat
