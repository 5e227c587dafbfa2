+define+PPR_LEAN
-f dv/unit/lane_rx/files.f
