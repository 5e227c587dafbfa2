# =============================================================================
# synth_equiv.tcl : synthesis of one build with stages for eqcheck
# =============================================================================
# usage: gatesyn tools/synth_equiv.tcl BUILD OUTDIR [DEFINE ..]
set build   [lindex $argv 0]
set out_dir [lindex $argv 1]
set defines [lrange $argv 2 end]
set hier    0
source tools/synth_read.tcl

# The stages guide the proof and leave the netlist as make synth writes it
synthesize -stages $out_dir/$build.stages
write_netlist $out_dir/$build.v
report_results
