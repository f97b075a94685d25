# ============================================================================
# nkr.sdc  Clocks and port delays for the top level and each unit
# ============================================================================
# ASAP7 units: picoseconds and femtofarads.

# ----------------------------------------------------------------------------
# Clocks
# ----------------------------------------------------------------------------
# The flow takes the synthesis target from the first clk_period line. pclk
# is timed at its highest frequency, 350 MHz.
set clk_period  2034.5
set pclk_period 2857.0

# The layout's clock tree hook (pnr_cts.tcl) sources this file a second time
# with nkr_unit_reference set, and that pass gives the unit-port delays again
# and nothing else.
set reference_pass [info exists ::nkr_unit_reference]

if {!$reference_pass} {
  create_clock -name clk -period $clk_period [get_ports clk]
}

set has_pclk [expr {[llength [get_ports -quiet pclk]] > 0}]
if {$has_pclk && !$reference_pass} {
  create_clock -name pclk -period $pclk_period [get_ports pclk]

  # The APB bridge passes its request and response as held words, each
  # qualified by a flag that crosses through a two-flop synchronizer. Every
  # path between the clocks is bounded by one clk period, so a held word
  # settles before its qualifier leaves the synchronizer on either side.
  # The clocks are unrelated, so hold between them is not checked.
  set_max_delay -ignore_clock_latency -from [get_clocks pclk] -to [get_clocks clk] $clk_period
  set_max_delay -ignore_clock_latency -from [get_clocks clk] -to [get_clocks pclk] $clk_period
  set_false_path -hold -from [get_clocks pclk] -to [get_clocks clk]
  set_false_path -hold -from [get_clocks clk] -to [get_clocks pclk]
}

# ----------------------------------------------------------------------------
# Budgets
# ----------------------------------------------------------------------------
# Ports of the chip connect to the link SerDes or a neighbouring block, which
# may put logic on its side, so the chip keeps 1,235 ps of the core period.
set chip_in_max  800.0
set chip_in_min  100.0
set chip_out_max 800.0
set chip_out_min -50.0

# The APB bus keeps 40 % of the pclk period on each side of the chip port.
set apb_in_max   [expr {0.4 * $pclk_period}]
set apb_in_min   200.0
set apb_out_max  [expr {0.4 * $pclk_period}]
set apb_out_min  -100.0

# Unit ports are registered at both ends unless listed below. Such a port
# gets 150 ps for clock-to-output and wire at the driving end and 150 ps for
# wire and setup at the taking end, so nearly the whole period belongs to the
# logic inside the unit.
#
# Unit-port delays are given against the clock as it reaches the registers,
# because the register at the far end of the port sits on the same clock
# tree. Against the port clock, a unit laid out alone failed hold at every
# directly registered input by the insertion delay of its tree (119 to 140 ps
# at WC, 69 to 83 ps at BC in the layout of dl_lane). While the clock is
# ideal (synthesis, floorplan, placement) both are the same. After the clock
# tree is built, the hook names a register clock pin of median insertion
# delay, and the unit-port delays are given with it as -reference_pin, so
# that they follow the tree at each corner. A virtual clock does not serve.
# OpenROAD keeps it ideal, and set_clock_latency takes one value for every
# corner, where the tree is about 55 ps later at WC than at BC. Chip and APB
# ports keep the port clock, because their far end is outside the chip.
set unit_reference {}
if {$reference_pass} {
  set unit_reference [list -reference_pin $::nkr_unit_reference]
}
set reg_in_max   150.0
set reg_in_min   20.0
set reg_out_max  150.0
set reg_out_min  0.0

# A port that the RTL drives through logic after its last register shares
# the period evenly with the unit that takes it.
set half_period  [expr {$clk_period / 2.0}]

# The weight-store grants are combinational from the requests, and the
# requesters drive their requests and take their grants through logic, so one
# cycle holds three segments in two units. The half-period rule would leave
# nothing for the grant logic in wst, so the cycle is split by the measured
# segments with margin (architecture document, section 8.1).
set loop_launch  450.0
set loop_grant   500.0
set loop_capture [expr {$clk_period - $loop_launch - $loop_grant}]

# ----------------------------------------------------------------------------
# Port classes
# ----------------------------------------------------------------------------
# Ports of the chip, by name
set chip_pattern  {^(ul_in_|ul_out_|dl_in_|dl_out_|up_tx_|up_rx_|dn0_tx_|dn0_rx_|dn1_tx_|dn1_rx_|irq$)}
set apb_pattern   {^(psel|penable|pwrite|paddr|pwdata|prdata|pready|pslverr)$}

# The chip's reset ports enter reset synchronizers. In a unit, rst_n is the
# output of the core reset synchronizer of nkr_top and is timed as a
# registered unit input, for recovery and removal at every reset pin.
set chip_level    [expr {[info exists ::env(DESIGN_NAME)] && $::env(DESIGN_NAME) eq "nkr_top"}]
set reset_pattern [expr {$chip_level ? {^(rst_n|presetn)$} : {^presetn$}}]

# Requests and grants of the weight-store loop. che's estimate write takes
# the store's port ahead of every request, so it is a request of the loop
# although che drives it from a register.
set loop_requests {wgen_rd_req wgen_wr_req gram_rd_req ld0_rd_req ld1_rd_req che_wr_valid}
set loop_grants   {wst_wgen_rd_gnt wst_wgen_wr_gnt wst_gram_rd_gnt wst_ld0_rd_gnt wst_ld1_rd_gnt}

# Unit ports driven through logic (a mux, gate, RAM read or feed-through
# after the last register), including the unit inputs that the top level
# gathers or selects through gates. make synth-ports lists them from the
# elaborated RTL of the default build, and the list must follow it whenever
# a unit changes which outputs it registers. The read data of a RAM wrapper
# counts, because it leaves through the wrapper's row and hold muxes.
set shared_ports {
  che_pil_rdata
  dl_dn_data           dl_dn_last           dl_dn_valid          dl_mac_ld_bundle
  dl_mac_ld_gen        dl_mac_ld_valid      dl_mac_set           dl_mac_user
  dl_mac_valid         dl_mac_zero          dl_up_dl_ready
  gram_err             gram_inv_data        gram_inv_last        gram_inv_valid
  gram_up_data         gram_up_last         gram_up_valid
  ing_dat_bundle       ing_dat_data         ing_dat_flags        ing_dat_gen
  ing_dat_last         ing_dat_snap         ing_dat_tag          ing_dat_valid
  inv_dn_data          inv_dn_last          inv_dn_valid         inv_err
  inv_gram_ready       inv_wgen_data        inv_wgen_last        inv_wgen_valid
  ld0_req
  ld1_req
  lnk_c0_det_data      lnk_c0_det_last      lnk_c0_det_valid     lnk_c0_gram_data
  lnk_c0_gram_last     lnk_c0_gram_valid    lnk_c1_det_data      lnk_c1_det_last
  lnk_c1_det_valid     lnk_c1_gram_data     lnk_c1_gram_last     lnk_c1_gram_valid
  lnk_cnt              lnk_dn_dl_ready      lnk_dn_inv_ready     lnk_err
  lnk_link_up          lnk_up_det_ready     lnk_up_dl_data       lnk_up_dl_last
  lnk_up_dl_valid      lnk_up_gram_ready    lnk_up_inv_data      lnk_up_inv_last
  lnk_up_inv_valid
  mac_dat_ready        mac_dl_beat          mac_dl_ld_ready      mac_dl_ld_set
  mac_dl_user          mac_hold_gen         mac_hold_sub         mac_re_bundle
  mac_re_flags         mac_re_gen           mac_re_meta          mac_re_snap
  mac_re_tag           mac_re_valid         mac_wgen_ld_bundle   mac_wgen_ld_gen
  mac_wgen_ld_set      mac_wgen_ld_valid    mac_wgen_row_ready
  post_c0_det_ready    post_c1_det_ready    post_up_data         post_up_last
  post_up_valid
  top_cnt              top_err
  wgen_err             wgen_inv_ready       wgen_mac_dl_ready    wgen_mac_ld_ready
  wgen_mac_mu_data     wgen_rd_slot         wgen_up_inv_ready    wgen_wr_data
  wgen_wr_quad         wgen_wr_slot
  wst_ld0_meta         wst_ld1_meta         wst_rd_data
}

# Ports of modules laid out alone (make pnr) that the enclosing unit drives or
# takes through logic, which make synth-ports does not see because they are
# not unit ports. A name stays harmless once its port is registered.
set module_ports {
  cmac_re_next         cmac_im_next
  out_valid
  lane_coef_c0
  a_re                 a_im                 a_exp                r_re
  r_im                 r_exp                q_re                 q_im
  q_exp                diag
  stage_len            stage_last           stage_start          stage_crc
  stage_data
}

proc port_base {port} {
  regsub {\[[0-9]+\]$} [get_full_name $port] {} base
  return $base
}

proc port_class {base} {
  global chip_pattern apb_pattern shared_ports module_ports loop_requests loop_grants
  if {[regexp $apb_pattern $base]} {
    return apb
  }
  if {[lsearch -exact $loop_requests $base] >= 0} {
    return request
  }
  if {[lsearch -exact $loop_grants $base] >= 0} {
    return grant
  }
  if {[regexp $chip_pattern $base]} {
    return chip
  }
  if {[lsearch -exact $shared_ports $base] >= 0 || [lsearch -exact $module_ports $base] >= 0} {
    return shared
  }
  return reg
}

# ----------------------------------------------------------------------------
# Port delays
# ----------------------------------------------------------------------------
foreach port [all_inputs -no_clocks] {
  set base [port_base $port]
  set class [port_class $base]
  if {[regexp $reset_pattern $base] || ($reference_pass && $class in {apb chip})} {
    continue
  }
  switch $class {
    apb {
      set_input_delay -clock pclk -max $apb_in_max $port
      set_input_delay -clock pclk -min $apb_in_min $port
    }
    chip {
      set_input_delay -clock clk -max $chip_in_max $port
      set_input_delay -clock clk -min $chip_in_min $port
    }
    shared {
      set_input_delay -clock clk {*}$unit_reference -max $half_period $port
      set_input_delay -clock clk {*}$unit_reference -min $reg_in_min  $port
    }
    request {
      set_input_delay -clock clk {*}$unit_reference -max $loop_launch $port
      set_input_delay -clock clk {*}$unit_reference -min $reg_in_min  $port
    }
    grant {
      set_input_delay -clock clk {*}$unit_reference -max [expr {$loop_launch + $loop_grant}] $port
      set_input_delay -clock clk {*}$unit_reference -min $reg_in_min $port
    }
    default {
      set_input_delay -clock clk {*}$unit_reference -max $reg_in_max $port
      set_input_delay -clock clk {*}$unit_reference -min $reg_in_min $port
    }
  }
}

foreach port [all_outputs] {
  set class [port_class [port_base $port]]
  if {$reference_pass && $class in {apb chip}} {
    continue
  }
  switch $class {
    apb {
      set_output_delay -clock pclk -max $apb_out_max $port
      set_output_delay -clock pclk -min $apb_out_min $port
    }
    chip {
      set_output_delay -clock clk -max $chip_out_max $port
      set_output_delay -clock clk -min $chip_out_min $port
    }
    shared {
      set_output_delay -clock clk {*}$unit_reference -max $half_period $port
      set_output_delay -clock clk {*}$unit_reference -min $reg_out_min $port
    }
    request {
      set_output_delay -clock clk {*}$unit_reference -max [expr {$loop_grant + $loop_capture}] $port
      set_output_delay -clock clk {*}$unit_reference -min $reg_out_min $port
    }
    grant {
      set_output_delay -clock clk {*}$unit_reference -max $loop_capture $port
      set_output_delay -clock clk {*}$unit_reference -min $reg_out_min  $port
    }
    default {
      set_output_delay -clock clk {*}$unit_reference -max $reg_out_max $port
      set_output_delay -clock clk {*}$unit_reference -min $reg_out_min $port
    }
  }
}

if {$reference_pass} {
  return
}

# The chip's resets are asserted asynchronously and released through the
# reset synchronizers, so the paths from these ports are not timed. The
# delays are still given so that every port is constrained.
if {$chip_level} {
  set_input_delay -clock clk -max $reg_in_max [get_ports rst_n]
  set_input_delay -clock clk -min $reg_in_min [get_ports rst_n]
  set_false_path -from [get_ports rst_n]
}
if {[llength [get_ports -quiet presetn]] > 0} {
  set_input_delay -clock pclk -max $apb_in_max [get_ports presetn]
  set_input_delay -clock pclk -min $apb_in_min [get_ports presetn]
  set_false_path -from [get_ports presetn]
}

# ----------------------------------------------------------------------------
# Drive and load
# ----------------------------------------------------------------------------
set_driving_cell -lib_cell BUFx4_ASAP7_75t_R -pin Y [all_inputs -no_clocks]
set_load 2.0 [all_outputs]
