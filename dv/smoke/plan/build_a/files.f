-f dv/smoke/plan/files.f
-GBUILD_A=1
