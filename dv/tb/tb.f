-f dv/tb/bench.f
-f dv/formal/sva.f
