current_design wtn_top

# clocks
set sys_period 15.625
set tst_period 31.25
set tck_period 62.5

create_clock -name clk_sys -period $sys_period [get_ports clk_sys]
create_clock -name clk_tst -period $tst_period [get_ports clk_tst]
create_clock -name tck -period $tck_period [get_ports tck]

# clock mux in wtn_occ
# The mux output is the OR of two gated clocks, so each gate output carries its own generated
# clock. Everything clocked from the mux, and each dom_clk port, then times against the source
# that really drives it.
set mux_gate_sys [get_pins {u_occ.u_mux.u_gate_a.u_cell/GCLK}]
set mux_gate_tst [get_pins {u_occ.u_mux.u_gate_b.u_cell/GCLK}]

create_generated_clock -name clk_mux_sys -source [get_ports clk_sys] -divide_by 1 $mux_gate_sys
create_generated_clock -name clk_mux_tst -source [get_ports clk_tst] -divide_by 1 $mux_gate_tst

# falling-phase group gates
# Each group ORs a gate on the mux output with a gate on its inverse. The second one pulses at the
# falling clk_sys edge and carries its own clock, which replaces the mux clocks past its output,
# so a falling-phase group times against it at the dom_clk port. The clock is derived from
# clk_mux_sys alone, because ATE sessions refuse staggered shift.
set fall_gate_cells [get_cells {u_occ.g_gate*.u_gate_fall.u_cell}]
set fall_gates [get_pins -of_objects $fall_gate_cells -filter "name == GCLK"]
if {[llength $fall_gates] != 4} {
  error "constraint.sdc expects 4 falling-phase group gates, found [llength $fall_gates]"
}
create_generated_clock -name clk_mux_sys_fall -source $mux_gate_sys -master_clock clk_mux_sys \
    -divide_by 1 -invert $fall_gates

# The three sources come from separate oscillators or pins. Signals that cross between them go
# through the wtn_sync family, or, inside wtn_occ, change only while the other clock is gated off.
set_clock_groups -asynchronous \
    -group [get_clocks {clk_sys clk_mux_sys clk_mux_sys_fall}] \
    -group [get_clocks {clk_tst clk_mux_tst}] \
    -group [get_clocks {tck}]

# shared generator
# wtn_prpg runs on the mux output, so its flops take clk_mux_sys in LBIST sessions and clk_mux_tst
# in ATE shift. Its clk_sys controls pass only with the mux's clk_sys gate enabled and its clk_tst
# controls only with the clk_tst gate enabled, and each enable is low and still while the other
# clock drives the mux, so the clk_sys to clk_mux_tst and clk_tst to clk_mux_sys paths into it
# carry no event. The session-kind bit changes only while the framer issues no control or the
# mux is on clk_sys. A system reset is the exception, because it may cut a tester step, but every
# slice loads its seed and every ATE pattern clears the generator before its state is read.
# Between the last edge of one mux clock and the first of the other both gates stay closed for
# at least two edges of each, so the generator's own paths from one mux clock to the other carry
# no event either. The groups above already leave these paths untimed, and the false paths
# below state them. clk_sys to clk_mux_sys and clk_tst to clk_mux_tst are timed.
set_false_path -from [get_clocks clk_sys] -to [get_clocks clk_mux_tst]
set_false_path -from [get_clocks clk_tst] -to [get_clocks clk_mux_sys]
set_false_path -from [get_clocks {clk_mux_sys clk_mux_sys_fall}] -to [get_clocks clk_mux_tst]
set_false_path -from [get_clocks clk_mux_tst] -to [get_clocks {clk_mux_sys clk_mux_sys_fall}]

# port environment
set_driving_cell -lib_cell sg13g2_buf_4 -pin X [all_inputs -no_clocks]
set_load 0.010 [all_outputs]

# input and output delays
# Maximum delays leave 30 % of the period to logic outside the block. The minimum input delay
# and the output hold time stand for the shortest external path.
set io_max_share 0.30
set input_min 0.20
set output_hold 0.20

proc port_delays {clock period inputs outputs {options {}}} {
  set max_delay [expr {$::io_max_share * $period}]
  if {[llength $inputs] > 0} {
    set_input_delay -clock $clock {*}$options -max $max_delay -add_delay $inputs
    set_input_delay -clock $clock {*}$options -min $::input_min -add_delay $inputs
  }
  if {[llength $outputs] > 0} {
    set_output_delay -clock $clock {*}$options -max $max_delay -add_delay $outputs
    set_output_delay -clock $clock {*}$options -min [expr {-$::output_hold}] -add_delay $outputs
  }
}

port_delays clk_sys $sys_period \
    [get_ports {rst_sys_n psel penable pwrite paddr* pwdata* pstrb* pprot*
                otp_prdata* otp_pready otp_pslverr qaccept_n qdeny qactive}] \
    [get_ports {prdata* pready pslverr otp_psel otp_penable otp_pwrite otp_paddr* otp_pwdata*
                otp_pstrb* otp_pprot* qreq_n fault_det fault_inf irq}]

port_delays clk_tst $tst_period \
    [get_ports {rst_tst_n ate_si*}] \
    [get_ports {ate_so*}]

port_delays tck $tck_period \
    [get_ports {trst_n tms tdi}] \
    {}

# tdo and tdo_en are launched on the falling tck edge and captured on the next rising one
port_delays tck $tck_period {} [get_ports {tdo tdo_en}]

# APB reads
# paddr, psel and pwrite are set in the setup phase and held through the access phase, and the
# requester samples prdata, pready and pslverr at the end of an access cycle, so no earlier than
# the second clk_sys edge after the one that launched the address. The read multiplexer from
# these inputs to the read outputs is combinational (wtn_acc), so it has two cycles, less the
# port delays. penable rises one cycle before the sample and keeps the single cycle. The hold
# check stays at the launching edge.
set apb_request [get_ports {paddr* psel pwrite}]
set apb_response [get_ports {prdata* pready pslverr}]
set_multicycle_path 2 -setup -from $apb_request -to $apb_response
set_multicycle_path 1 -hold -from $apb_request -to $apb_response

# domain scan and control ports
# The domain shifts and captures on dom_clk, which runs through the mux and the group gates,
# so these ports are timed against the clock as it leaves at each dom_clk port. dom_clk itself
# is a clock output and has no port delay.
set dom_inputs [get_ports {dom_so*}]
set dom_outputs [get_ports {dom_se dom_si* dom_rst_n dom_test_mode dom_iso_en dom_hold_en
                            dom_mem_bypass dom_tp_en*}]

# dom_tp_en changes only at a slice load, an ate entry and x0, each at least a shift window
# before the next capture, but it is timed as a single-cycle output like dom_se.
# In launch-on-shift dom_se falls at the launch edge and the domain captures one period later, so
# its fall is a single-cycle path. dom_se keeps the single-cycle delays below in both launch modes
# and must never get a multicycle exception, although launch-on-capture leaves it two cycles.

for {set group 0} {$group < 4} {incr group} {
  set reference [list -reference_pin [get_ports "dom_clk\[$group\]"]]
  port_delays clk_mux_sys $sys_period $dom_inputs $dom_outputs $reference
  port_delays clk_mux_tst $tst_period $dom_inputs $dom_outputs $reference
}

# observation points
# Points 8g to 8g+7 are nets of group g's logic, sampled on the rising clk_sys edge of the group's
# capture pulses. Capture runs on clk_sys in every session and ate sessions observe nothing, so
# only the rising-phase system clock at the group's own dom_clk port is timed.
set points_per_group 8
for {set group 0} {$group < 4} {incr group} {
  set obs_names {}
  for {set point [expr {$group * $points_per_group}]} \
      {$point < ($group + 1) * $points_per_group} {incr point} {
    lappend obs_names "dom_tp_obs\[$point\]"
  }
  set reference [list -reference_pin [get_ports "dom_clk\[$group\]"]]
  port_delays clk_mux_sys $sys_period [get_ports $obs_names] {} $reference
}

# staggered shift
# Chains 40g to 40g+39 belong to group g. When group g shifts on the falling edge, dom_si still
# changes at the rising edge, half a period before the group samples it, and the domain's last
# cells launch dom_so at the falling edge into a falling-edge sampler in wtn_misr, a whole period.
# The port delays are those of the rising phase, against the falling-phase clock at the port,
# except that dom_si leaves the domain its share of the half period only. With the share of a
# whole period the half-period setup left no room for the hold delay that the same port needs
# against the rising-phase clocks, which arrive at the dom_clk ports well after the scan-in
# register's clock.
# dom_se and the other control outputs keep the rising-phase delays only, because dom_se changes
# two and a half cycles before a falling-phase group's first shift and half a period after its last.
set chains_per_group 40
for {set group 0} {$group < 4} {incr group} {
  set si_names {}
  set so_names {}
  for {set chain [expr {$group * $chains_per_group}]} \
      {$chain < ($group + 1) * $chains_per_group} {incr chain} {
    lappend si_names "dom_si\[$chain\]"
    lappend so_names "dom_so\[$chain\]"
  }
  set reference [list -reference_pin [get_ports "dom_clk\[$group\]"]]
  port_delays clk_mux_sys_fall $sys_period [get_ports $so_names] {} $reference
  port_delays clk_mux_sys_fall [expr {$sys_period / 2}] {} [get_ports $si_names] $reference
}

# A rising-phase unload is sampled on the rising edge only and a falling-phase unload on the
# falling edge only, so the half-period paths between the two kinds are false.
set_false_path -from [get_clocks clk_mux_sys] -through $dom_inputs \
    -fall_to [get_clocks clk_sys]
set_false_path -from [get_clocks clk_mux_sys_fall] -through $dom_inputs \
    -rise_to [get_clocks clk_sys]

# memory test bus
# The selected memory is clocked by dom_clk[GROUP], on the falling-phase clock for the shift pulses
# of a falling-phase group and on the rising-phase clock otherwise. GROUP and PHASE are register
# fields, so the bus is timed against both clocks at every dom_clk port. wtn_mbist launches the bus
# from a rising and a falling register set and samples dom_mb_rdata on both edges of clk_sys.
set mb_outputs [get_ports {dom_mb_sel* dom_mb_addr* dom_mb_wdata* dom_mb_we dom_mb_re}]
set mb_inputs [get_ports {dom_mb_rdata*}]

for {set group 0} {$group < 4} {incr group} {
  set reference [list -reference_pin [get_ports "dom_clk\[$group\]"]]
  port_delays clk_mux_sys $sys_period $mb_inputs $mb_outputs $reference
  port_delays clk_mux_sys_fall $sys_period $mb_inputs $mb_outputs $reference
}

# A falling-phase shift pulse and a capture pulse of the same group are at least two and a half
# periods apart in either order, because whole periods without a pulse separate the two kinds.
# The bus and read-data paths from one kind to the other therefore get two and a half periods in
# place of the half period that the edges imply. They are real paths, so they are not declared
# false. The hold checks stay at the default edges.
set_multicycle_path 3 -setup -fall_from [get_clocks clk_sys] -through $mb_outputs \
    -to [get_clocks clk_mux_sys]
set_multicycle_path 2 -hold -fall_from [get_clocks clk_sys] -through $mb_outputs \
    -to [get_clocks clk_mux_sys]
set_multicycle_path 3 -setup -rise_from [get_clocks clk_sys] -through $mb_outputs \
    -to [get_clocks clk_mux_sys_fall]
set_multicycle_path 2 -hold -rise_from [get_clocks clk_sys] -through $mb_outputs \
    -to [get_clocks clk_mux_sys_fall]
set_multicycle_path 3 -setup -from [get_clocks clk_mux_sys] -through $mb_inputs \
    -fall_to [get_clocks clk_sys]
set_multicycle_path 2 -hold -from [get_clocks clk_mux_sys] -through $mb_inputs \
    -fall_to [get_clocks clk_sys]
set_multicycle_path 3 -setup -from [get_clocks clk_mux_sys_fall] -through $mb_inputs \
    -rise_to [get_clocks clk_sys]
set_multicycle_path 2 -hold -from [get_clocks clk_mux_sys_fall] -through $mb_inputs \
    -rise_to [get_clocks clk_sys]
