+define+FORWARD
+define+PEER_DOWN
-y rtl
rtl/bfa_pkg.sv
rtl/bfa_lock_pkg.sv
formal/bfa_lock_formal.sv
formal/tb_bfa_lock_formal.sv
