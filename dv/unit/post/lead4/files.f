-GMARKER_LEAD_DATA=4
-f dv/unit/post/files.f
