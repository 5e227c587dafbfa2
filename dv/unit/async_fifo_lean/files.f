+define+PPR_LEAN
-f dv/unit/async_fifo/files.f
