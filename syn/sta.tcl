# Pre-placement timing of the synthesized netlist at both corners
set build $::env(SYNTH_BUILD)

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

puts "SECTION setup"
report_checks -corner WC -path_delay max -group_path_count 5 -format full_clock_expanded -digits 1
puts "SECTION hold"
report_checks -corner BC -path_delay min -group_path_count 3 -digits 1
puts "SECTION summary"
report_worst_slack -corner WC -max -digits 1
report_worst_slack -corner BC -min -digits 1
report_tns -digits 1
