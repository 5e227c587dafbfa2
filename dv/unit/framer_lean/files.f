+define+PPR_LEAN
-f dv/unit/framer/files.f
