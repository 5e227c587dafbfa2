[options]
mode bmc
depth 40
multiclock on

[engines]
abc bmc3

[script]
read_slang -D FORMAL -D SYNTHESIS ppr_pkg.sv ppr_sync_bit.sv ppr_reset_sync.sv ppr_reset_hold.sv ppr_async_fifo.sv ppr_tap_fsm.sv ppr_tap_shift.sv ppr_tap.sv ppr_regs.sv tap_reset_formal.sv --top tap_reset_formal
prep -flatten -top tap_reset_formal
memory_map
opt_clean
dffunmap
chtype -map $dff $__step_dff w:gclk %co1:+[CLK] t:$dff %i
chtype -map $dff $__race_dff w:tck %co1:+[CLK] t:$dff %i
chtype -map $adff $__race_adff w:tck %co1:+[CLK] t:$adff %i
chtype -map $aldff $__race_aldff w:tck %co1:+[CLK] t:$aldff %i
techmap -map race_map.v t:$__race_* t:$__step_dff %u
opt_clean

[files]
../../rtl/pkg/ppr_pkg.sv
../../rtl/common/ppr_sync_bit.sv
../../rtl/common/ppr_reset_sync.sv
../../rtl/common/ppr_reset_hold.sv
../../rtl/common/ppr_async_fifo.sv
../../rtl/tap/ppr_tap_fsm.sv
../../rtl/tap/ppr_tap_shift.sv
../../rtl/tap/ppr_tap.sv
../../rtl/tap/ppr_regs.sv
tap_reset_formal.sv
race_map.v
