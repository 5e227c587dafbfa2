+define+PPR_LEAN
-f dv/unit/scan_dist/files.f
