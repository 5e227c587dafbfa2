+define+PPR_LEAN
-f dv/unit/deskew/files.f
