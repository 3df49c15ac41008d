-f dv/checkers/sched.f
-f dv/checkers/time.f
-f dv/checkers/loop.f
-f dv/checkers/acq.f
