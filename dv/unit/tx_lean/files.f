+define+PPR_LEAN
-f dv/unit/tx/files.f
