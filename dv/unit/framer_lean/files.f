+define+PPR_LEAN
rtl/pkg/ppr_pkg.sv
rtl/common/ppr_pulse_queue.sv
-f rtl/framer/framer.f
dv/unit/framer/framer_tb_pkg.sv
dv/unit/framer/tb.sv
