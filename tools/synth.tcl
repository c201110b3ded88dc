# usage: gatesyn tools/synth.tcl TOP OUT_DIR THREADS [SOURCES...]
# SOURCES are Verilog files or .f lists (paths relative to the list); modules
# that they leave out are taken from rtl/, so a unit needs only its own file
lassign $argv top out_dir threads
set sources [lrange $argv 3 end]

set root [file normalize [file join [file dirname [info script]] ..]]
set rtl_dir [file join $root rtl]
set sdc_file [file join $root syn mqr_rx.sdc]
set platform [file join $::env(FLOW_HOME) platforms asap7]
set lib_dir [file join $platform lib NLDM]

if {$top eq "" || $out_dir eq ""} {
  error "usage: gatesyn tools/synth.tcl TOP OUT_DIR THREADS \[SOURCES...\]"
}
if {$threads eq ""} {
  set threads 1
}
file mkdir $out_dir

# file lists
proc read_file_list {list_file} {
  set base [file dirname [file normalize $list_file]]
  set channel [open $list_file r]
  set text [read $channel]
  close $channel
  regsub -all -line {(//|#).*$} $text {} text
  set files {}
  set words [regexp -all -inline {\S+} $text]
  for {set index 0} {$index < [llength $words]} {incr index} {
    set word [lindex $words $index]
    switch -glob -- $word {
      +incdir+* {
        foreach dir [lrange [split $word +] 2 end] {
          read_rtl -include [file join $base $dir]
        }
      }
      +define+* {
        foreach define [lrange [split $word +] 2 end] {
          read_rtl -define $define
        }
      }
      -I {
        read_rtl -include [file join $base [lindex $words [incr index]]]
      }
      -I* {
        read_rtl -include [file join $base [string range $word 2 end]]
      }
      -f - -F {
        set files [concat $files [read_file_list [file join $base [lindex $words [incr index]]]]]
      }
      -* - +* {
        error "$list_file: unsupported entry $word"
      }
      default {
        lappend files [file join $base $word]
      }
    }
  }
  return $files
}

set rtl_files {}
foreach source $sources {
  if {[string match "*.f" $source]} {
    set rtl_files [concat $rtl_files [read_file_list $source]]
  } else {
    lappend rtl_files [file normalize $source]
  }
}
if {[llength $rtl_files] == 0} {
  lappend rtl_files [file join $rtl_dir $top.v]
}

# slow corner cells first, because the first library sets the time unit (ps)
# and the macro libraries are written in ns
foreach group {AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz
               OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib
               SIMPLE_RVT_SS_nldm_211120.lib.gz} {
  read_liberty [file join $lib_dir asap7sc7p5t_$group]
}
set macros {fakeram7_2048x39 fakeram7_256x32 fakeram7_128x64
            fakeram7_256x256 fakeram_256x128 fakeram_256x64 fakeram7_64x256
            fakeregfile_128x64 fakeregfile_32x46}
foreach macro $macros {
  read_liberty [file join $lib_dir $macro.lib]
}

read_lef [file join $platform lef asap7_tech_1x_201209.lef]
read_lef [file join $platform lef asap7sc7p5t_28_R_1x_220121a.lef]
foreach macro $macros {
  read_lef [file join $platform lef $macro.lef]
}

# cells that the layout flow bars
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}
set_tie_cells -high {TIEHIx1_ASAP7_75t_R H} -low {TIELOx1_ASAP7_75t_R L} -per_port
set_design_rules -same_polarity
set_reset_inputs rst_n
set_thread_count $threads

# a unit takes the parameters of a build from SYNTH_PARAMETERS (NAME=VALUE ...),
# and SYNTH_STAGES names a folder for the stages that guide equivalence checks
set parameter_args {}
if {[info exists ::env(SYNTH_PARAMETERS)]} {
  foreach assignment $::env(SYNTH_PARAMETERS) {
    lappend parameter_args -parameter $assignment
  }
}
set stage_args {}
if {[info exists ::env(SYNTH_STAGES)] && $::env(SYNTH_STAGES) ne ""} {
  set stage_args [list -stages $::env(SYNTH_STAGES)]
}

read_rtl -top $top {*}$parameter_args -include $rtl_dir -library_dir $rtl_dir -ignore_assertions $rtl_files
read_sdc $sdc_file
synthesize {*}$stage_args

write_netlist [file join $out_dir $top.v]
report_results > [file join $out_dir results.rpt]
report_cell_usage > [file join $out_dir cells.rpt]
report_memories > [file join $out_dir memories.rpt]
report_estimate > [file join $out_dir estimate.rpt]
report_checks -path_count 20 -format end > [file join $out_dir endpoints.rpt]
report_checks -path_count 5 -digits 1 > [file join $out_dir timing.rpt]

# summary line
set all_cells [get_cells *]
set macro_count 0
foreach cell $all_cells {
  if {[string match "fake*" [get_property $cell ref_name]]} {
    incr macro_count
  }
}
set worst [worst_slack -max]
set summary [format "%s cells %d macros %d worst_slack_ps %.1f tns_ps %.1f" $top \
  [llength $all_cells] $macro_count $worst [total_negative_slack -max]]
set channel [open [file join $out_dir summary.txt] w]
puts $channel $summary
close $channel
puts $summary

# an untimed design or a missed clock fails the run, after the reports are out
if {$worst >= 1e29} {
  puts "no path of $top is timed"
  exit 1
}
if {$worst < 0} {
  puts "$top misses the clock by [format %.1f [expr {-$worst}]] ps"
  exit 1
}
