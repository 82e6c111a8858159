-f rtl/bfa.f
-f dv/models/models.f
dv/gate/tb_reset_x.sv
