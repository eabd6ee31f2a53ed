set build $::env(SYNTH_BUILD)
set top $::env(SYNTH_TOP)
set units $::env(SYNTH_UNITS)
set path_count 10
set full_report $build/sta_paths.rpt

define_corners WC BC
foreach lib $::env(WC_LIBS) {
  read_liberty -corner WC $lib
}
foreach lib $::env(BC_LIBS) {
  read_liberty -corner BC $lib
}
read_verilog $build/results/asap7/$top/base/1_2_yosys.v
link_design $top
read_sdc $::env(SDC_FILE)

# DATA ENDPOINTS
# Only flop data pins and output ports are checked before placement. Clock pins, pulse widths
# and slew limits wait for the placed design, because the clock is ideal and nets have no wires.
set unit_ends [dict create]
foreach pin [all_registers -data_pins] {
  set parts [split [get_full_name $pin] /]
  set owner [expr {[llength $parts] > 2 ? [lindex $parts 0] : "top"}]
  dict lappend unit_ends $owner $pin
}
foreach port [all_outputs] {
  dict lappend unit_ends top $port
}
set data_ends [concat {*}[dict values $unit_ends]]

set input_ports [dict create]
foreach port [all_inputs] {
  regsub {\[\d+\]$} [get_full_name $port] {} base
  if {$base ni {i_clk i_rst_n}} {
    dict lappend input_ports $base $port
  }
}

proc path_line {tag corner path_end} {
  set start [get_full_name [get_property $path_end startpoint]]
  set end [get_full_name [get_property $path_end endpoint]]
  set slack [format %.1f [get_property $path_end slack]]
  set arrival [format %.1f [get_property [lindex [get_property $path_end points] end] arrival]]
  return "$tag $corner $slack $arrival $start $end"
}

proc worst_paths {corner delay count args} {
  return [find_timing_paths -corner $corner -path_delay $delay -to $::data_ends {*}$args \
    -group_path_count $count -endpoint_path_count 1 -sort_by_slack]
}

# FULL PATH REPORTS
report_checks -corner WC -path_delay max -to $data_ends -group_path_count 3 \
  -format full_clock_expanded -fields {fanout} -digits 1 > $full_report
report_checks -corner BC -path_delay min -to $data_ends -group_path_count 3 \
  -digits 1 >> $full_report

# WORST PATHS
puts "SECTION paths"
foreach path_end [worst_paths WC max $path_count] {
  puts [path_line setup WC $path_end]
}
foreach path_end [worst_paths WC max $path_count -from [all_registers -clock_pins]] {
  puts [path_line internal WC $path_end]
}
foreach path_end [worst_paths BC min $path_count] {
  puts [path_line hold BC $path_end]
}

# INPUT PATHS
# Every input carries its 30 % budget as input delay, so the arrival column includes it.
puts "SECTION inputs"
dict for {base ports} $input_ports {
  foreach path_end [worst_paths WC max 1 -from $ports] {
    puts [path_line "input $base" WC $path_end]
  }
}
set aligner_ends {}
foreach pin [dict get $unit_ends u_input] {
  if {[regexp {^u_input/g_module\[\d+\]\.u_align(er)?\.} [get_full_name $pin]]} {
    lappend aligner_ends $pin
  }
}
if {[llength $aligner_ends]} {
  foreach path_end [find_timing_paths -corner WC -path_delay max \
                      -from [dict get $input_ports i_mod_data] -to $aligner_ends \
                      -group_path_count $path_count -endpoint_path_count 1 -sort_by_slack] {
    puts [path_line link WC $path_end]
  }
  report_checks -corner WC -path_delay max -from [dict get $input_ports i_mod_data] \
    -to $aligner_ends -fields {fanout} -digits 1 >> $full_report
}

# UNITS
puts "SECTION units"
foreach owner [concat $units top] {
  if {![dict exists $unit_ends $owner]} {
    puts "no endpoints in $owner"
    continue
  }
  foreach {check corner delay} {setup WC max hold BC min} {
    foreach path_end [find_timing_paths -corner $corner -path_delay $delay \
                        -to [dict get $unit_ends $owner] -group_path_count 1] {
      puts [path_line "unit $owner $check" $corner $path_end]
    }
  }
}

# SUMMARY
# A path end dies at the next path search, so every slack is read before the next call.
puts "SECTION summary"
foreach {check corner delay} {setup WC max hold BC min} {
  set worst [get_property [lindex [worst_paths $corner $delay 1] 0] slack]
  set total 0.0
  set count 0
  foreach path_end [worst_paths $corner $delay [llength $data_ends] -slack_max 0] {
    set total [expr {$total + [get_property $path_end slack]}]
    incr count
  }
  puts [format "summary %s %s %.1f %.1f %d" $check $corner $worst $total $count]
}
puts "SECTION end"
