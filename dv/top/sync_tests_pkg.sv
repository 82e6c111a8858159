package sync_tests_pkg;
  import bfa_pkg::*;
  import bfa_tb_pkg::*;

  // Class members are set and read through handles, which the lint does not follow, and
  // each included file holds a group of classes named for its subject
  /* verilator lint_off UNUSEDSIGNAL */
  /* verilator lint_off UNDRIVEN */
  /* verilator lint_off DECLFILENAME */

  typedef class sync_env;

  // A conditional between two string literals is sized as a vector by some tools and padded
  function automatic string choose(bit condition, string when_true, string when_false);
    if (condition) return when_true;
    return when_false;
  endfunction

  `include "sync_coverage.svh"
  `include "sync_model.svh"
  `include "sync_scoreboard.svh"
  `include "sync_thread.svh"
  `include "sync_env.svh"
  `include "sync_tests.svh"
  `include "bfa_directed_tests.svh"

endpackage
