set build $::env(SYNTH_BUILD)
set path_count 20

define_corners WC BC
foreach lib $::env(WC_LIBS) {
  read_liberty -corner WC $lib
}
foreach lib $::env(BC_LIBS) {
  read_liberty -corner BC $lib
}
read_verilog $build/results/asap7/vae_top/base/1_2_yosys.v
link_design vae_top
read_sdc $::env(SDC_FILE)

# One line per path end, so that the report can read them back
proc list_paths {tag corner delay count args} {
  set ends [find_timing_paths -corner $corner -path_delay $delay {*}$args \
    -group_path_count $count -endpoint_path_count 1 -sort_by_slack]
  foreach path_end $ends {
    set start [get_full_name [get_property $path_end startpoint]]
    set end [get_full_name [get_property $path_end endpoint]]
    set slack [format %.1f [get_property $path_end slack]]
    puts "$tag $corner $slack $start $end"
  }
}

puts "SECTION setup"
report_checks -corner WC -path_delay max -group_path_count 3 -format full_clock_expanded -digits 1
puts "SECTION hold"
report_checks -corner BC -path_delay min -group_path_count 3 -digits 1

puts "SECTION paths"
list_paths setup WC max $path_count
list_paths internal WC max $path_count -from [all_registers -clock_pins]
list_paths hold BC min $path_count

# Worst setup slack of every endpoint under 1 ns, for the per-unit table
puts "SECTION endpoints"
set ends [find_timing_paths -corner WC -path_delay max -group_path_count 100000 \
  -endpoint_path_count 1 -slack_max 1000]
foreach path_end $ends {
  set slack [format %.1f [get_property $path_end slack]]
  puts "endpoint $slack [get_full_name [get_property $path_end endpoint]]"
}

puts "SECTION summary"
puts "wns setup WC [format %.1f [worst_slack -corner WC -max]]"
puts "wns hold BC [format %.1f [worst_slack -corner BC -min]]"
puts "tns setup WC [format %.1f [total_negative_slack -corner WC -max]]"
puts "tns hold BC [format %.1f [total_negative_slack -corner BC -min]]"
puts "SECTION end"
