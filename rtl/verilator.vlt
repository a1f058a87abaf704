`verilator_config
// Assertions sample rst_ni in their disable iff clause; the logic itself uses it only as an asynchronous reset.
lint_off -rule SYNCASYNCNET
// Compact shapes the ASAP7 macro mapping; the behavioral RAM model has no macros.
lint_off -rule UNUSEDPARAM -file "*/pna_ram_sp.sv" -match "*'Compact'*"
