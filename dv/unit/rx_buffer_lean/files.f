+define+PPR_LEAN
-f dv/unit/rx_buffer/files.f
