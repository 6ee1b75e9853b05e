# Constraints of one unit of wme_top laid out on its own, ASAP7 (times in
# picoseconds). WME_UNIT names the unit.
set unit $::env(WME_UNIT)
set clock_period 2080

create_clock -name core_clk -period $clock_period [get_ports clk_i]
set_clock_uncertainty 40 [get_clocks core_clk]

# In layout, port delays count from the clock at one of the unit's registers,
# because the registers of the neighbouring units sit behind trees of about the
# same latency, at each corner. A virtual clock that followed the tree took the
# fast corner's latency at one end of a path and the slow corner's at the other,
# some 130 ps apart.
set port_clock [list -clock core_clk]
if {[info exists ::env(WME_LAYOUT)]} {
  set reference_pins {}
  foreach pin [all_registers -edge_triggered -clock_pins] {
    if {[regexp {/CLK$} [get_full_name $pin]]} {
      lappend reference_pins [get_full_name $pin]
    }
  }
  lappend port_clock -reference_pin [get_pins [lindex [lsort $reference_pins] 0]]
}

# Port budgets. Every link between units is given a time after the clock edge
# by which the sending unit must drive its port; the receiving unit sees it
# 100 ps later, the allowance for the wire and repeaters between units. The
# output delay is then the period less that time.
set wire_between_units 100

# Outputs that come straight from a register, such as abort and the filled
# sequence numbers, which fan out to several units or feed a compare there, and
# ime's window read request
set direct_time 400

# Outputs decoded from registers of the sending unit, possibly gated by abort
# or by a direct register input
set registered_time 800

# Outputs that follow a registered input of the same unit combinationally, such
# as the read arbiter's ready, which follows the clients' valids
set follow_time 1150

# Outputs that follow such a late input in turn, such as cur's command ready,
# which follows the read arbiter's ready
set second_follow_time 1450

# Ports of wme_top itself keep the budgets of the top-level constraints
set top_input_max 600
set top_input_min 40
set top_output_max 600
set top_output_min 40

# Hold: a receiving register needs the data to hold for 30 ps after the edge,
# which covers its own hold time and the skew between the units' clock trees,
# and no sending register changes its port earlier than that
set unit_input_min 30
set unit_output_min -30

proc unit_ports {names} {
  set ports {}
  foreach name $names {
    foreach port [get_ports -quiet [list $name ${name}\[*\]]] {
      lappend ports $port
    }
  }
  return $ports
}

proc budget_inputs {names send_time} {
  set ports [unit_ports $names]
  if {[llength $ports] > 0} {
    set arrival [expr {$send_time + $::wire_between_units}]
    set_input_delay -max $arrival {*}$::port_clock $ports
    set_input_delay -min $::unit_input_min {*}$::port_clock $ports
  }
}

proc budget_outputs {names send_time} {
  set ports [unit_ports $names]
  if {[llength $ports] > 0} {
    set_output_delay -max [expr {$::clock_period - $send_time}] {*}$::port_clock $ports
    set_output_delay -min $::unit_output_min {*}$::port_clock $ports
  }
}

proc top_inputs {names} {
  set ports [unit_ports $names]
  set_input_delay -max $::top_input_max {*}$::port_clock $ports
  set_input_delay -min $::top_input_min {*}$::port_clock $ports
}

proc top_outputs {names} {
  set ports [unit_ports $names]
  set_output_delay -max $::top_output_max {*}$::port_clock $ports
  set_output_delay -min $::top_output_min {*}$::port_clock $ports
}

# Defaults: every link carries registered data
set data_inputs {}
foreach port [all_inputs] {
  if {[get_name $port] ni {clk_i rst_ni}} {
    lappend data_inputs $port
  }
}
set_input_delay -max [expr {$registered_time + $wire_between_units}] {*}$port_clock $data_inputs
set_input_delay -min $unit_input_min {*}$port_clock $data_inputs
set_output_delay -max [expr {$clock_period - $registered_time}] {*}$port_clock [all_outputs]
set_output_delay -min $unit_output_min {*}$port_clock [all_outputs]
set_load 2.0 [all_outputs]

# Abort comes straight from ctl's register to every unit
budget_inputs abort_i $direct_time

# Ports of each unit that differ from the defaults
switch $unit {
  wme_ctl {
    top_inputs reg_req_i
    top_outputs {reg_rsp_o irq_o}
    budget_outputs abort_o $direct_time
    # rdma's ready follows the valid of the descriptor read, and wdma's that
    # of the completion entry
    budget_inputs desc_req_ready_i $follow_time
    budget_inputs completion_ready_i $follow_time
  }
  wme_sched {
    # mvp's stripe centre valid is registered; the ready follows it
    budget_outputs stripe_center_ready_o $follow_time
    # cur's command ready follows the read arbiter's ready
    budget_inputs cur_cmd_ready_i $second_follow_time
  }
  wme_rdma {
    top_inputs mem_rsp_i
    top_outputs mem_req_o
    # Round-robin grant of the clients' valids in the same cycle
    budget_outputs req_ready_o $follow_time
  }
  wme_wdma {
    top_inputs mem_rsp_i
    top_outputs mem_req_o
    # The completion ready follows ctl's completion valid
    budget_outputs completion_ready_o $follow_time
  }
  wme_swm {
    budget_outputs filled_seq_o $direct_time
    # ime's window read request leaves its issue registers with no logic behind
    # them. The read address takes most of the cycle from there to the register
    # files, whose clock comes early.
    budget_inputs {ime_read_valid_i ime_read_i} $direct_time
    budget_inputs fill_req_ready_i $follow_time
  }
  wme_cur {
    budget_inputs read_req_ready_i $follow_time
    # The command ready waits for the read request to be taken
    budget_outputs cur_cmd_ready_o $second_follow_time
    # ime's block ready follows cur's block valid
    budget_inputs block_ready_i $follow_time
  }
  wme_mvp {
    budget_inputs read_req_ready_i $follow_time
    budget_inputs stripe_center_ready_i $follow_time
  }
  wme_ime {
    budget_inputs filled_seq_i $direct_time
    # The window read request is the issue stage's own register, which swm's
    # budget above relies on
    budget_outputs {window_read_valid_o window_read_o} $direct_time
    # agg's ready comes straight from its register and gates the search start
    budget_inputs agg_ready_i $direct_time
    # A search that needs a new block starts when cur's block is valid
    budget_outputs block_ready_o $follow_time
  }
  wme_fme {
    budget_inputs result_ready_i $follow_time
  }
  wme_agg {
    budget_outputs ready_o $direct_time
  }
  wme_bip {
    # The result ready follows the record ready of wdma
    budget_outputs fme_result_ready_o $follow_time
  }
  default {
    error "wme_unit.sdc: no port budgets for $unit"
  }
}

# The reset tree is built in layout; synthesis leaves the reset untimed
if {[info exists ::env(WME_LAYOUT)]} {
  set_input_delay -max $top_input_max {*}$::port_clock [get_ports rst_ni]
  set_input_delay -min $top_input_min {*}$::port_clock [get_ports rst_ni]
}
