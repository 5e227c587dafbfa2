+define+PPR_LEAN
-f dv/unit/cmd/files.f
