// The port bench on a die with a peer, with the link answering bit-15 commands and reads.

module tb_bfa_axi_port_peer;

  tb_bfa_axi_port #(
      .NumThreads (96),
      .PeerThreads(128)
  ) bench ();

endmodule
