# Turns the mapped netlist into one flat module of Yosys primitives that Verilator and Icarus both read.
# The standard cells take their function from the Liberty views, because the platform's Verilog cell
# models are built on UDPs. The memory macros stay as instances of the models in pna_gls_macros.v.
yosys -import
set top $::env(GLS_TOP)

foreach lib $::env(GLS_LIBS) {
  read_liberty -ignore_miss_func $lib
}
read_verilog -lib $::env(GLS_MACROS)
read_verilog $::env(GLS_NETLIST)
hierarchy -check -top $top

# Flip-flops and latches stay cell instances, each with its process in a scope of its own. Icarus looks a
# process's signals up by name in its scope, which takes hours with every flop in the top scope.
setattr -mod -unset keep_hierarchy
set sequential {}
foreach object [tee -q -s result.string select -list {*}{t:$_DFF* t:$_DFFSR* t:$_DLATCH* %u %u}] {
  lappend sequential [lindex [split $object /] 0]
}
set sequential [lsort -unique $sequential]
setattr -mod -set keep_hierarchy 1 {*}$sequential
flatten -noscopeinfo
opt_clean -purge
hierarchy -top $top

# Only primitives, sequential cells and memory macros may remain
set other [list $top/t:* $top/t:\$* %d $top/t:fakeram7_* %d $top/t:fakeregfile_* %d]
foreach cell $sequential {
  lappend other $top/t:$cell %d
}
select -assert-none {*}$other
tee -o $::env(GLS_OUT).stat stat
yosys rename $top pna_gls_netlist
write_verilog -noattr $::env(GLS_OUT)
