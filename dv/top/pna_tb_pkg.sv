// Classes of the top-level testbench: stimulus, reference model and scoreboard.
package pna_tb_pkg;
  import pna_pkg::*;

  `include "tb_util.svh"
  `include "tb_frame.svh"
  `include "tb_cmd.svh"
  `include "tb_model.svh"
  `include "tb_drivers.svh"
  `include "tb_env.svh"
  `include "tb_tests.svh"

endpackage
