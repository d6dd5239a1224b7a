-GMARKER_LEAD_DATA=4
-GBUILD_A=1
-f dv/unit/post/files.f
