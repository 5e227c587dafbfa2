[tasks]
first
last

[options]
mode bmc
depth 27

[engines]
abc bmc3

[script]
first: read_slang -G CHANNEL=0 -D FORMAL -D SYNTHESIS -G ORDER=1 ppr_pkg.sv ppr_clock_gate.sv ICGx1_ASAP7_75t_R.sv ppr_scan_select.sv ppr_scan_shift_sequencer.sv shift_sequencer_formal.sv --top shift_sequencer_formal
last:  read_slang -G CHANNEL=511 -D FORMAL -D SYNTHESIS -G ORDER=1 ppr_pkg.sv ppr_clock_gate.sv ICGx1_ASAP7_75t_R.sv ppr_scan_select.sv ppr_scan_shift_sequencer.sv shift_sequencer_formal.sv --top shift_sequencer_formal
blackbox ICGx1_ASAP7_75t_R
prep -top shift_sequencer_formal
async2sync

[files]
../../rtl/pkg/ppr_pkg.sv
../../rtl/common/ppr_clock_gate.sv
../../rtl/common/macros/ICGx1_ASAP7_75t_R.sv
../../rtl/scan/ppr_scan_select.sv
../../rtl/scan/ppr_scan_shift_sequencer.sv
shift_sequencer_formal.sv
