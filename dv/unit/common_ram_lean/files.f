+define+PPR_LEAN
-f dv/unit/common_ram/files.f
