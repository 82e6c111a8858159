-f rtl/bfa.f
-f dv/models/models.f
-f dv/gate/bench.f
