# One timing mode per corner in every layout step
#
# The port delays of a run are on the virtual clock clk_io, whose latency
# stands for the clock tree of the whole block (see the Constraints section
# of the sign-off document). That tree is about twice as slow at WC as at BC,
# so one figure for both corners would ask an output to hold past a BC tree
# that has long passed, and would let an input change before a WC tree has
# arrived. The flow reads the liberty files of each corner into one mode, so
# this file, sourced at the start of every step's design load, gives each
# corner a mode of its own: the step's SDC is read into both modes, and each
# mode takes the latency of its corner from syn/constraint.sdc
# (io_latency_wc, io_latency_bc). A scene named after the corner joins the
# corner's libraries to its mode, so every report and repair of the flow that
# names a corner, and every one that looks at all corners, times it with its
# own latency. The WC mode is the current one, so the SDC that a step writes
# carries the WC figures, and the next step sets both again.

source $::env(PLATFORM_DIR)/liberty_suppressions.tcl

if {[info procs nh_flow_read_sdc] eq ""} {
  # Latency of each corner, from the constraint file
  set nh_sdc_file [open $::env(NH_ROOT)/syn/constraint.sdc]
  set nh_sdc_text [read $nh_sdc_file]
  close $nh_sdc_file
  set ::nh_io_latency [dict create]
  foreach corner $::env(CORNERS) {
    set name [string tolower $corner]
    if {![regexp -line "^set io_latency_$name (\[0-9.\]+)" $nh_sdc_text -> value]} {
      error "syn/constraint.sdc sets no io_latency_$name"
    }
    dict set ::nh_io_latency $corner $value
  }
  unset nh_sdc_file nh_sdc_text

  # The flow's corners become scenes once the modes exist, so the libraries
  # are read without a corner here
  rename define_corners nh_flow_define_corners
  proc define_corners {args} {
    set ::nh_corners $args
  }
  rename read_liberty nh_flow_read_liberty
  proc read_liberty {args} {
    set at [lsearch -exact $args -corner]
    if {$at >= 0} {
      set args [lreplace $args $at [expr {$at + 1}]]
    }
    nh_flow_read_liberty {*}$args
  }

  # The libraries of a corner are those read from its files
  proc nh_corner_libraries {corner} {
    set names {}
    foreach file $::env([string toupper $corner]_LIB_FILES) {
      foreach lib [get_libs *] {
        if {[file normalize [get_property $lib filename]] eq [file normalize $file]} {
          lappend names [get_name $lib]
        }
      }
    }
    if {[llength $names] == 0} {
      error "no library read for corner $corner"
    }
    return [lsort -unique $names]
  }

  proc nh_mode {corner} {
    return [string tolower $corner]
  }

  rename read_sdc nh_flow_read_sdc
  proc read_sdc {args} {
    set file [lindex $args end]
    foreach corner $::env(CORNERS) {
      # Commands in the file apply to the mode being read
      set ::nh_reading_sdc 1
      try {
        nh_flow_read_sdc -mode [nh_mode $corner] $file
      } finally {
        set ::nh_reading_sdc 0
      }
    }
    if {![info exists ::nh_scenes]} {
      foreach corner $::env(CORNERS) {
        define_scene $corner -mode [nh_mode $corner] -liberty [nh_corner_libraries $corner]
      }
      set ::nh_scenes $::env(CORNERS)
    }
    # Once there are scenes, the mode that commands change is that of the
    # current scene
    foreach corner $::env(CORNERS) {
      sta::set_cmd_scene $corner
      if {[sta::cmd_mode_name] ne [nh_mode $corner]} {
        error "scene $corner is not in mode [nh_mode $corner]"
      }
      set latency [dict get $::nh_io_latency $corner]
      set_clock_latency -source $latency [get_clocks clk_io]
      # Until the tree is built the registers' clock is ideal, with the
      # same latency. A propagated clock ignores it.
      set_clock_latency $latency [get_clocks clk_i]
    }
    sta::set_cmd_scene [lindex $::env(CORNERS) 0]
  }

  # Commands of the flow that change a clock's constraints apply to every mode
  set ::nh_reading_sdc 0
  foreach command {set_propagated_clock unset_propagated_clock} {
    rename $command nh_flow_$command
    proc $command {objects} [string map [list @command@ $command] {
      if {$::nh_reading_sdc} {
        nh_flow_@command@ $objects
        return
      }
      set current [sta::cmd_scene]
      set names {}
      foreach object $objects {
        lappend names [get_name $object]
      }
      foreach corner $::env(CORNERS) {
        sta::set_cmd_scene $corner
        set targets {}
        foreach name $names {
          set clock [get_clocks -quiet $name]
          if {[llength $clock] == 0} {
            error "@command@ takes clocks here, and $name is none in mode [nh_mode $corner]"
          }
          lappend targets {*}$clock
        }
        nh_flow_@command@ $targets
      }
      sta::set_cmd_scene $current
    }]
  }
}
