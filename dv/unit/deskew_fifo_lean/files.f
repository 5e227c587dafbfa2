+define+PPR_LEAN
-f dv/unit/deskew_fifo/files.f
