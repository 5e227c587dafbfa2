[options]
mode bmc
depth 12

[engines]
abc bmc3

[script]
read_slang -D FORMAL -D SYNTHESIS -G ORDER=1 ppr_pkg.sv ppr_ram_1r1w.sv ppr_forward.sv forward_formal.sv --top forward_formal
prep -top forward_formal
async2sync

[files]
../../rtl/pkg/ppr_pkg.sv
../../rtl/common/ppr_ram_1r1w.sv
../../rtl/forward/ppr_forward.sv
forward_formal.sv
