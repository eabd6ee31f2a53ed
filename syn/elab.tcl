# Read the whole design and refuse latches, loops and bad drivers
set n_modules $::env(N_MODULES)
set n_lanes $::env(N_LANES)
set build [expr {[info exists ::env(BUILD)] ? $::env(BUILD) : "build"}]

yosys read_slang -D SYNTHESIS --ignore-assertions --keep-hierarchy -F rtl/vae.f --top vae_top -GN_MODULES=$n_modules -GN_LANES=$n_lanes
yosys hierarchy -check -top vae_top

# read_slang ties an undriven net to x through a buffer, so look for those
# before proc adds its own don't-care values
yosys write_rtlil $build/elab_read.il
set handle [open $build/elab_read.il r]
set undriven 0
set in_buf 0
while {[gets $handle line] >= 0} {
  if {[regexp {^\s*cell \$buf } $line]} {
    set in_buf 1
  } elseif {[regexp {^\s*end$} $line]} {
    set in_buf 0
  } elseif {($in_buf && [regexp {connect \\A .*[0-9]+'[01zx]*x} $line])
            || [regexp {^  connect .*[0-9]+'[01zx]*x} $line]} {
    incr undriven
    puts "elab: undriven: [string trim $line]"
  }
}
close $handle
if {$undriven > 0} {
  error "elab: $undriven undriven net(s), see $build/elab_read.il"
}

yosys proc
yosys opt_clean

# unintended latches
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr

# multiply driven nets and loops inside each module, then loops across modules
yosys check -assert
yosys flatten
yosys scc -expect 0
yosys stat
puts "elab: no latch, loop, undriven or multiply driven net"
