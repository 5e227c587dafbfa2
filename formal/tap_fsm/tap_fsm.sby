[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL ppr_pkg.sv ppr_tap_fsm.sv tap_fsm_formal.sv --top tap_fsm_formal
prep -top tap_fsm_formal
async2sync

[files]
../../rtl/pkg/ppr_pkg.sv
../../rtl/tap/ppr_tap_fsm.sv
tap_fsm_formal.sv
