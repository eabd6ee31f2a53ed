# Read the whole design and refuse latches, loops and bad drivers
set n_modules $::env(N_MODULES)
set n_lanes $::env(N_LANES)
set build [expr {[info exists ::env(BUILD)] ? $::env(BUILD) : "build"}]

yosys read_slang --ignore-assertions -F rtl/vae.f --top vae_top -GN_MODULES=$n_modules -GN_LANES=$n_lanes
yosys hierarchy -check -top vae_top
yosys proc
yosys flatten
yosys opt_clean

# unintended latches
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr

# loops and multiply driven nets
yosys check -assert

# read_slang ties an undriven net to x, so look for x constants
yosys write_rtlil $build/elab.il
set handle [open $build/elab.il r]
set undriven 0
while {[gets $handle line] >= 0} {
  if {[regexp {^\s*connect .*[0-9]+'[01zx]*x} $line]} {
    incr undriven
    puts "elab: undriven: [string trim $line]"
  }
}
close $handle
if {$undriven > 0} {
  error "elab: $undriven undriven net(s), see $build/elab.il"
}
yosys stat
puts "elab: no latch, loop, undriven or multiply driven net"
