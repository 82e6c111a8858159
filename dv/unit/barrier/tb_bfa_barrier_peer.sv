// The barrier bench at the dual-die configuration, with bit-15 lock commands and peer-busy threads.
module tb_bfa_barrier_peer;
  import bfa_pkg::*;

  tb_bfa_barrier #(.Cfg(BfaDualDieCfg)) u_bench ();

endmodule
