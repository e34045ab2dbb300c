-f dv/coverage/axi.f
-f dv/coverage/dep.f
-f dv/coverage/flow.f
-f dv/coverage/sched.f
-f dv/coverage/scat.f
-f dv/coverage/stream.f
-f dv/coverage/tc.f
