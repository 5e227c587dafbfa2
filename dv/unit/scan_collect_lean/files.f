+define+PPR_LEAN
-f dv/unit/scan_collect/files.f
