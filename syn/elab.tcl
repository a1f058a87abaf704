# Structural checks of the whole design at the three regression builds.
set build [expr {[info exists ::env(BUILD)] ? $::env(BUILD) : "build"}]
set failed 0

foreach {name queues lines fanin} {small 16 256 2 medium 64 1024 16 full 256 4096 64} {
  yosys design -reset
  yosys log -header "elab $name"
  yosys read_slang -D SYNTHESIS -f rtl/pna.f --top pna_top -G NumQueues=$queues -G PoolLines=$lines -G MaxFanin=$fanin
  yosys hierarchy -check -top pna_top
  yosys proc
  yosys flatten
  yosys opt_clean

  # Latches, combinational loops and multiply driven nets
  yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr
  yosys check -assert

  # The frontend ties an undriven net to x, so any x constant left in the netlist is an undriven net.
  set netlist "$build/elab/pna_top_$name.il"
  yosys write_rtlil $netlist
  set fh [open $netlist r]
  set undriven 0
  while {[gets $fh line] >= 0} {
    if {[regexp {^\s*connect\s+(\S+)\s+(\d+'[01]*x[01x]*)} $line -> lhs rhs]} {
      puts "elab $name: undriven or x-driven: $lhs <- $rhs"
      incr undriven
    }
  }
  close $fh
  if {$undriven > 0} {
    puts "elab $name: FAIL, $undriven undriven connections"
    set failed 1
  } else {
    puts "elab $name: clean"
  }
}

if {$failed} {
  error "elab failed"
}
