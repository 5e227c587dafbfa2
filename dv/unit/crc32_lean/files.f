+define+PPR_LEAN
rtl/pkg/ppr_pkg.sv
rtl/common/ppr_pulse_queue.sv
-f rtl/framer/framer.f
dv/unit/crc32/tb.sv
