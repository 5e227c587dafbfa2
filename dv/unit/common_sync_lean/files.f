+define+PPR_LEAN
-f dv/unit/common_sync/files.f
