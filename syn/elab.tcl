# Read the whole design and refuse latches, loops and bad drivers
set build [expr {[info exists ::env(BUILD)] ? $::env(BUILD) : "build"}]
set block [expr {[info exists ::env(BLOCK)] ? $::env(BLOCK) : ""}]

# make -j elab elaborates both blocks at the same time in one build folder, so each has its own
# scratch files.
set scratch [expr {$block eq "evb" ? "$build/elab_evb" : "$build/elab"}]

# The event buffer is read with its RAM macros as black boxes, because its flop models hold
# about 800,000 bits.
if {$block eq "evb"} {
  set top vae_evb_top
  yosys read_slang -D SYNTHESIS -D VAE_ASAP7_MACROS --ignore-assertions --keep-hierarchy \
    --blackboxed-module fakeram7_2048x39 --blackboxed-module fakeram7_256x256 -F rtl/evb.f \
    syn/fakeram7_2048x39_ports.v syn/fakeram7_256x256_ports.v --top $top \
    -GN_MODULES=$::env(N_MODULES) -GEVENTS=$::env(EVENTS)
} else {
  set top vae_top
  yosys read_slang -D SYNTHESIS --ignore-assertions --keep-hierarchy -F rtl/vae.f --top $top \
    -GN_MODULES=$::env(N_MODULES) -GN_LANES=$::env(N_LANES)
}
yosys hierarchy -check -top $top

# read_slang ties an undriven net to x through a buffer, so look for those
# before proc adds its own don't-care values
yosys write_rtlil ${scratch}_read.il
set handle [open ${scratch}_read.il r]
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
  error "elab: $undriven undriven net(s), see ${scratch}_read.il"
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

# INPUT TO OUTPUT PATHS
# The cone walk only passes through combinational cells, so memories are mapped to flops and
# logic first. A read port left as a memory cell would hide a path through its address.
yosys memory -nomap
yosys memory_map
yosys select -assert-none t:\$mem*

set allowed_inputs {i_psel i_penable}
set allowed_outputs {o_pready o_prdata o_pslverr}

proc selected_ports {scratch command} {
  yosys tee -q -o ${scratch}_select.txt select -list {*}$command
  set handle [open ${scratch}_select.txt r]
  set ports {}
  while {[gets $handle line] >= 0} {
    if {[regexp "^$::top/(\\S+)\$" [string trim $line] -> port]} {
      lappend ports $port
    }
  }
  close $handle
  return $ports
}

set inputs [selected_ports $scratch "$top/i:*"]
if {[llength $inputs] == 0} {
  error "elab: no input port found for the path check"
}

# APB3 lets PREADY follow PSEL within the access cycle. If the walk misses that path it cannot
# be trusted to find any other.
if {[lsearch -exact [selected_ports $scratch "$top/w:i_psel %coe* $top/o:* %i"] o_pready] < 0} {
  error "elab: the cone walk does not see i_psel reach o_pready"
}

set paths 0
foreach input $inputs {
  foreach output [selected_ports $scratch "$top/w:$input %coe* $top/o:* %i"] {
    if {[lsearch -exact $allowed_inputs $input] >= 0
        && [lsearch -exact $allowed_outputs $output] >= 0} {
      continue
    }
    puts "elab: combinational path from $input to $output"
    incr paths
  }
}
if {$paths > 0} {
  error "elab: $paths input to output path(s) without a flop"
}
puts "elab: [llength $inputs] inputs checked, no input reaches an output without a flop apart from the APB response"
