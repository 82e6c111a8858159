rtl/bfa_pkg.sv
rtl/bfa_ram_1r1w.sv
rtl/bfa_fifo.sv
rtl/bfa_reg_slice.sv
rtl/bfa_rotate_pick.sv
rtl/bfa_axi_beat_addr.sv
rtl/bfa_axi_read_path.sv
rtl/bfa_axi_write_path.sv
rtl/bfa_resp_order.sv
rtl/bfa_resp_read_return.sv
rtl/bfa_resp_write_return.sv
rtl/bfa_resp_slots.sv
rtl/bfa_axi_port.sv
-f dv/models/models.f
dv/unit/axi_port/tb_bfa_axi_port.sv
dv/unit/axi_port/tb_bfa_axi_port_small.sv
dv/unit/axi_port/tb_bfa_axi_port_peer.sv
