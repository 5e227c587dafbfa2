# =============================================================================
# layout_cts.tcl : reset timing from the clock tree on
# =============================================================================
# The constraints leave every asynchronous reset pin out of timing, as the
# reset nets have no buffer tree before placement. The exception is taken
# back here, ahead of the clock tree, so that the repair after the tree and
# every later step time recovery and removal of each reset synchronizer output.
set reset_pins [all_registers -async_pins]
unset_path_exceptions -to $reset_pins
puts "reset timing: [llength $reset_pins] asynchronous pins timed from the clock tree on"
