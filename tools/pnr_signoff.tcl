set signoff_file [file join $::env(REPORTS_DIR) 6_signoff.rpt]
set channel [open $signoff_file w]

# the period that every path was timed at, at full precision like the slacks
puts $channel [format "clock_period clk %.9g" [get_property [get_clocks clk] period]]

# worst setup and hold slack by corner, over every path group
foreach corner $::env(CORNERS) {
  foreach {side delay} {setup max hold min} {
    set paths [find_timing_paths -path_delay $delay -corner $corner -group_path_count 1]
    if {[llength $paths] == 0} {
      puts $channel "slack $corner $side none"
    } else {
      set slack [get_property [lindex $paths 0] slack]
      foreach path [lrange $paths 1 end] {
        set slack [expr {min($slack, [get_property $path slack])}]
      }
      # full precision, because a slack of -0.04 ps written to one decimal
      # reads as -0.0 and would pass, and a period 0.04 ps too long likewise
      puts $channel [format "slack %s %s %.9g" $corner $side $slack]
    }
  }
}

# registers that no clock reaches and endpoints that nothing constrains,
# whose paths the slacks above leave out
foreach {key option pattern} {
  unclocked_pins -no_clock {([0-9]+) unclocked}
  unconstrained_endpoints -unconstrained_endpoints {([0-9]+) unconstrained endpoint}
} {
  sta::redirect_string_begin
  check_setup -verbose $option
  set text [sta::redirect_string_end]
  set count 0
  regexp $pattern $text -> count
  puts $channel "$key $count"
}

# signal nets of two or more pins that have no wire
set signal_nets 0
set unrouted_nets 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted_nets
  }
}
puts $channel "signal_nets $signal_nets"
puts $channel "unrouted_nets $unrouted_nets"

# opens by metal, and a design rule check of the routed layout
puts $channel "wiring_faults [check_wiring]"
set drc_file [file join $::env(REPORTS_DIR) 6_signoff_drc.rpt]
drt::check_drc -output_file $drc_file
puts $channel "drc_report $drc_file"

close $channel
