# run from the repository root with the writer after it:
# yosys -p 'script dv/model/synth_cut.ys; write_verilog -noattr -noexpr build/cut/cut_capture.v'
read_slang -f dv/cut/cut.f dv/cut/cut_capture.sv --top cut_capture
synth:
hierarchy -top cut_capture
proc
flatten
setattr -set keep 1 w:u_top.group_q

# Enable extraction is left out on purpose. With it, a flop whose functional
# data is constant is swept, although a scan load can set it to either value.
setattr -set keep 1 t:$dff
opt -nodffe -nosdff
memory
opt -nodffe -nosdff
techmap
opt -fast -nodffe -nosdff
abc -g AND,NAND,OR,NOR,XOR,XNOR,MUX
opt_clean
stat
