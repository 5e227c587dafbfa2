+define+PPR_LEAN
-f dv/unit/crc32/files.f
