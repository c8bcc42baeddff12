# =============================================================================
# synth.tcl : gatesyn synthesis of one block at the slow corner
# =============================================================================

proc env_or {name default} {
  if {[info exists ::env($name)] && $::env($name) ne ""} {
    return $::env($name)
  }
  return $default
}

# Settings from flow.mk
foreach name {SYN_TOP SYN_FLIST SYN_LIBS SYN_SDC SYN_OUT} {
  if {![info exists ::env($name)] || $::env($name) eq ""} {
    puts stderr "synth.tcl: $name is not set"
    exit 1
  }
}

set top      $::env(SYN_TOP)
set out      $::env(SYN_OUT)
set threads  [env_or SYN_THREADS 4]
set params   [env_or SYN_PARAMS ""]
set dont_use [env_or SYN_DONT_USE ""]
set macros   [env_or SYN_MACROS ""]

# -----------------------------------------------------------------------------
# File list
# -----------------------------------------------------------------------------
# Takes the forms the project's lists use: sources, +incdir+, -I, -v and
# nested -f/-F lists; // and # start a comment.
proc read_flist {path sources_var incdirs_var} {
  upvar 1 $sources_var sources
  upvar 1 $incdirs_var incdirs
  set base [file dirname [file normalize $path]]
  set fh [open $path r]
  set text [read $fh]
  close $fh
  set pending ""
  foreach line [split $text "\n"] {
    regsub {//.*$} $line {} line
    regsub {^\s*#.*$} $line {} line
    foreach word [regexp -all -inline {\S+} $line] {
      if {$pending ne ""} {
        set target [file join $base $word]
        switch -- $pending {
          inc  { lappend incdirs $target }
          list { read_flist $target sources incdirs }
          lib  { lappend sources $target }
        }
        set pending ""
        continue
      }
      if {[string match +incdir+* $word]} {
        foreach dir [split [string range $word 8 end] +] {
          if {$dir ne ""} { lappend incdirs [file join $base $dir] }
        }
      } elseif {$word eq "-I"} {
        set pending inc
      } elseif {[string match -I* $word]} {
        lappend incdirs [file join $base [string range $word 2 end]]
      } elseif {$word eq "-f" || $word eq "-F"} {
        set pending list
      } elseif {$word eq "-v"} {
        set pending lib
      } elseif {[string match -* $word] || [string match +* $word]} {
        puts stderr "synth.tcl: option $word of $path is not taken"
      } else {
        lappend sources [file join $base $word]
      }
    }
  }
}

set sources {}
set incdirs {}
read_flist $::env(SYN_FLIST) sources incdirs

# -----------------------------------------------------------------------------
# Libraries and design
# -----------------------------------------------------------------------------
read_liberty $::env(SYN_LIBS)
foreach pattern $dont_use {
  set_dont_use -quiet $pattern
}

set rtl_args [list -top $top]
foreach dir [lsort -unique $incdirs] {
  lappend rtl_args -include $dir
}
foreach assignment $params {
  lappend rtl_args -parameter $assignment
}
foreach macro $macros {
  lappend rtl_args -blackbox $macro
}
read_rtl {*}$rtl_args $sources

# Registers keep their polarity, so that equivalence checks pair them
set_design_rules -same_polarity
set_reset_inputs rst_n
set_thread_count $threads

link_design $top
read_sdc $::env(SYN_SDC)

# -----------------------------------------------------------------------------
# Build
# -----------------------------------------------------------------------------
file mkdir $out
synthesize -stages [file join $out stages]
write_netlist [file join $out $top.v]

# -----------------------------------------------------------------------------
# Reports
# -----------------------------------------------------------------------------
puts "=== results"
report_results
puts "=== worst setup slack"
report_worst_slack -max
puts "=== total negative setup slack"
report_tns -max
puts "=== cell usage"
report_cell_usage -flat
puts "=== design area"
report_design_area
puts "=== estimate"
report_estimate -path_count 4
puts "=== paths"
report_checks -path_count 10
puts "=== design rule checks"
report_check_types -max_slew -max_capacitance -max_fanout -violators
