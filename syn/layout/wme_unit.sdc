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

# fme is laid out by its submodules: the top (with geometry) as wme_fme_top, filter
# and select as pieces of their own, and sad as wme_fme_sad_top with its two views
# of levels 1 to 3 as pieces. In the layout of a top, every pin of a submodule
# becomes a port named after the instance and pin (u_sad_cur_i). Each link below
# has one time, taken from the RTL of its sender, and it counts on both sides: the
# output delay of the sender and the input delay of the receiver. top is fme's own
# logic and port an input of wme_fme, which keeps the budget of the unit above.
set fme_links {
  {port.abort_i          u_filter.flush_i        400}
  {port.abort_i          u_select.flush_i        400}
  {port.abort_i          u_sad.flush_i           400}
  {port.engine_cfg_i     u_filter.taps_i         800}
  {port.engine_cfg_i     u_filter.shift_i        800}
  {port.engine_cfg_i     u_filter.length_i       800}
  {port.engine_cfg_i     u_select.cost_table_i   800}
  {port.window_read_data_i u_filter.read_data_i  800}

  {top.tag2_valid_q      u_filter.read_valid_i   400}
  {top.tag2_q            u_filter.read_tag_i     400}
  {top.pass_start        u_select.start_i        1150}
  {top.pass_ptr_q        u_select.start_buffer_i 400}
  {top.held_q            u_select.best_i         400}
  {top.held_q            u_select.cost_i         400}
  {top.geometry_q        u_select.pred_diff_i    400}
  {top.geometry_q        u_select.area_ok_i      400}
  {top.held_q            u_select.frac_enable_i  400}
  {top.held_q            u_select.lambda_i       400}
  {top.held_q            u_sad.cur_i             400}
  {top.pred_request_q    u_sad.pred_valid_i      400}
  {top.pred_buffer_q     u_sad.pred_buffer_i     400}
  {top.pred_view_q       u_sad.pred_view_i       400}

  {u_filter.row_write_o  u_sad.row_write_i       400}
  {u_filter.row_buffer_o u_sad.row_buffer_i      400}
  {u_filter.row_part_o   u_sad.row_part_i        400}
  {u_filter.row_strip_o  u_sad.row_strip_i       400}
  {u_filter.row_enable_o u_sad.row_enable_i      800}
  {u_filter.row_index_o  u_sad.row_index_i       800}
  {u_filter.int_rows_o   u_sad.int_rows_i        400}
  {u_filter.hor_rows_o   u_sad.hor_rows_i        400}
  {u_filter.ver_enable_o u_sad.ver_enable_i      800}
  {u_filter.ver_index_o  u_sad.ver_index_i       800}
  {u_filter.ver_rows_o   u_sad.ver_rows_i        400}
  {u_filter.dia_write_o  u_sad.dia_write_i       400}
  {u_filter.dia_buffer_o u_sad.dia_buffer_i      400}
  {u_filter.dia_part_o   u_sad.dia_part_i        400}
  {u_filter.dia_strip_o  u_sad.dia_strip_i       400}
  {u_filter.dia_enable_o u_sad.dia_enable_i      800}
  {u_filter.dia_index_o  u_sad.dia_index_i       800}
  {u_filter.dia_rows_o   u_sad.dia_rows_i        400}
  {u_filter.busy_o       top.busy                800}

  {u_select.start_ready_o  top.pass_start        800}
  {u_select.lane_valid_o   u_sad.lane_valid_i    400}
  {u_select.lane_level_o   u_sad.lane_level_i    400}
  {u_select.lane_buffer_o  u_sad.lane_buffer_i   400}
  {u_select.lane_view_o    u_sad.lane_view_i     400}
  {u_select.final_valid_o  top.collect_valid_q   800}
  {u_select.final_level_o  top.collect_valid_q   400}
  {u_select.final_buffer_o top.collect_buffer_q  400}
  {u_select.final_vec_o    top.collect_best_q    1150}
  {u_select.final_cost_o   top.collect_cost_q    1150}
  {u_select.share_free_o   top.shared_busy_q     800}
  {u_select.busy_o         top.busy              800}

  {u_sad.slot_sad_o      u_select.slot_sad_i     400}
  {u_sad.pred_o          top.result_q            400}
}

# The views inside sad take sad's inputs of the same names, straight from filter
# and select. They register their lane samples at the end of the lanes' stage, as
# sad does for level 0, and sad ORs the three registers in its next stage, so the
# samples are a link straight from a register at both ends.
set fme_views {u_views_level1 u_views_levels23}
set fme_view_outputs {first_o second_o}
set fme_view_time $direct_time

# Budgets of one piece from the links. In a top the ports of a submodule's pins
# are named after the pin, whichever side drives them.
proc fme_piece_budgets {piece} {
  set instances {
    wme_fme_filter u_filter wme_fme_select u_select wme_fme_sad_top u_sad
    wme_fme_views_level1 u_sad wme_fme_views_levels23 u_sad
  }
  set views_piece [string match wme_fme_views_* $piece]
  foreach link $::fme_links {
    lassign $link sender receiver time
    lassign [split $sender .] from output
    lassign [split $receiver .] to input
    if {$piece eq "wme_fme_top"} {
      if {$from eq "top" && [string match u_* $to]} {
        budget_outputs ${to}_$input $time
      } elseif {$to eq "top" && [string match u_* $from]} {
        budget_inputs ${from}_$output $time
      }
    } else {
      set instance [dict get $instances $piece]
      if {$from eq $instance && !$views_piece} {
        budget_outputs $output $time
      } elseif {$to eq $instance} {
        budget_inputs $input $time
      }
    }
  }
  if {$piece eq "wme_fme_top"} {
    budget_inputs result_ready_i $::follow_time
  }
  if {$views_piece} {
    budget_outputs $::fme_view_outputs $::fme_view_time
  }
  if {$piece eq "wme_fme_sad_top"} {
    foreach view $::fme_views {
      foreach output $::fme_view_outputs {
        budget_inputs ${view}_$output $::fme_view_time
      }
    }
  }
}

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
  wme_fme_top -
  wme_fme_filter -
  wme_fme_select -
  wme_fme_sad_top -
  wme_fme_views_level1 -
  wme_fme_views_levels23 {
    fme_piece_budgets $unit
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
