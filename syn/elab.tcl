# Structural checks of the whole design at the three regression builds.
set build [expr {[info exists ::env(BUILD)] ? $::env(BUILD) : "build"}]
set failed 0

foreach {name queues lines fanin} {small 16 256 2 medium 64 1024 16 full 256 4096 64} {
  yosys design -reset
  yosys log -header "elab $name"
  yosys read_slang -D SYNTHESIS -f rtl/pna.f --top pna_top -G NumQueues=$queues \
    -G PoolLines=$lines -G MaxFanin=$fanin
  yosys hierarchy -check -top pna_top
  yosys proc
  yosys flatten

  # The frontend drives an undriven net from x through a buffer cell (or a module-level connection), so
  # any such driver is an undriven net. Other x inputs, such as don't-care mux legs, are skipped.
  set netlist "$build/elab/pna_top_$name.il"
  yosys write_rtlil $netlist
  set fh [open $netlist r]
  set undriven 0
  set cell ""
  while {[gets $fh line] >= 0} {
    if {[regexp {^  cell\s+(\S+)\s+(\S+)} $line -> type inst]} {
      set cell $type
    } elseif {[regexp {^  end} $line]} {
      set cell ""
    }
    set xdrv [regexp {^  connect\s+(\S+)\s+(\d+'[01]*x[01x]*)} $line -> lhs rhs]
    if {!$xdrv && ($cell eq "\$buf" || $cell eq "\$pos")} {
      set xdrv [regexp {^    connect\s+\\A\s+(\d+'[01]*x[01x]*)} $line -> rhs]
      set lhs "$cell $inst"
    }
    if {$xdrv} {
      puts "elab $name: undriven: $lhs <- $rhs"
      incr undriven
    }
  }
  close $fh

  # Latches, combinational loops and multiply driven nets
  yosys opt_clean
  yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr
  yosys check -assert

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
