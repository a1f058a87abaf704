`verilator_config
// Assertions sample rst_ni in their disable iff clause; the logic itself uses it only as an asynchronous reset.
lint_off -rule SYNCASYNCNET
