rtl/bfa_pkg.sv
rtl/bfa_fifo.sv
rtl/bfa_peer_link_requester.sv
rtl/bfa_peer_link_home.sv
rtl/bfa_peer_link.sv
dv/unit/peer_link/tb_bfa_peer_link.sv
