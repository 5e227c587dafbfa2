+define+PPR_LEAN
-f dv/unit/tap_bridge/files.f
