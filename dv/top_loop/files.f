-f dv/top_s/files.f
