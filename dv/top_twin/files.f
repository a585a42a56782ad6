+define+SD_TWIN
-f dv/top/files.f
