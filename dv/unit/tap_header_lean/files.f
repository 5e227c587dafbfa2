+define+PPR_LEAN
-f dv/unit/tap_header/files.f
