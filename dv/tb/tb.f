-f dv/tb/bench.f
-f formal/checks.f
