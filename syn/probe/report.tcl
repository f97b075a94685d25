# ============================================================================
# report.tcl  Per-stage register-to-register timing of one probe
# ============================================================================
# Run through the flow's "run" target so that the corners and the SDC are
# loaded as every flow step loads them.

source $::env(SCRIPTS_DIR)/load.tcl
load_design 2_floorplan.odb 2_floorplan.sdc

set period [get_property [get_clocks clk] period]
set block  [ord::get_db_block]

# ----------------------------------------------------------------------------
# Stage registers and their combinational fan-in
# ----------------------------------------------------------------------------
proc stage_registers {block patterns} {
  set found {}
  foreach inst [$block getInsts] {
    if {![[$inst getMaster] isSequential]} {
      continue
    }
    set name [$inst getName]
    foreach pattern $patterns {
      if {[string match "*${pattern}*" $name]} {
        lappend found $inst
        break
      }
    }
  }
  return $found
}

# Walks back from the data pins to the previous registers and counts the
# logic cells on the way.
proc cone_cells {registers} {
  set queue {}
  foreach inst $registers {
    foreach iterm [$inst getITerms] {
      if {[$iterm isInputSignal] && [[$iterm getMTerm] getName] ne "CLK"} {
        lappend queue $iterm
      }
    }
  }
  array set seen {}
  while {[llength $queue] > 0} {
    set iterm [lindex $queue end]
    set queue [lrange $queue 0 end-1]
    set net [$iterm getNet]
    if {$net eq "NULL"} {
      continue
    }
    foreach driver [$net getITerms] {
      if {![$driver isOutputSignal]} {
        continue
      }
      set inst [$driver getInst]
      set name [$inst getName]
      if {[[$inst getMaster] isSequential] || [info exists seen($name)]} {
        continue
      }
      set seen($name) 1
      foreach input [$inst getITerms] {
        if {[$input isInputSignal]} {
          lappend queue $input
        }
      }
    }
  }
  return [array size seen]
}

# ----------------------------------------------------------------------------
# Table rows
# ----------------------------------------------------------------------------
set table [open $::env(REPORTS_DIR)/probe_stages.txt w]
foreach stage $::env(PROBE_STAGES) {
  set fields    [split $stage :]
  set label     [lindex $fields 0]
  set patterns  [split [lindex $fields 1] ,]
  set registers [stage_registers $block $patterns]
  if {[llength $registers] == 0} {
    error "stage $label: no register matches $patterns"
  }

  set data_pins {}
  foreach inst $registers {
    lappend data_pins [get_pins "[get_full_name [sta::find_instance [$inst getName]]]/D"]
  }
  set path [find_timing_paths -to $data_pins -path_delay max -corner WC]
  if {[llength $path] == 0} {
    error "stage $label: no timed path"
  }
  # The delay is the period less the slack, so it holds clock-to-output,
  # logic and setup.
  set slack [get_property $path slack]
  set delay [expr {$period - $slack}]
  set cells [cone_cells $registers]

  set row [format "%-16s %-12s %8.0f %8.0f %7d %5d" \
    $label $::env(FLOW_VARIANT) $delay $slack $cells [llength $registers]]
  puts "PROBE $row"
  puts $table $row
}
close $table
