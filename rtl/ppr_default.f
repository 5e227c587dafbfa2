rtl/pkg/ppr_pkg.sv
rtl/top/ppr_hstap.sv
