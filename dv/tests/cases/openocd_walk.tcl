# =============================================================================
# openocd_walk.tcl : IDCODE read and IR walk through the pin TAP
# =============================================================================
set failures 0
set marker  0xA5

proc fail {text} {
  global failures
  incr failures
  echo "MISMATCH $text"
}

# Bits of a hex string, least significant first
proc hex_bits {hex width} {
  set bits {}
  set digits [string range $hex 2 end]
  for {set i 0} {$i < $width} {incr i} {
    set position [expr {[string length $digits] - 1 - $i / 4}]
    if {$position < 0} {
      lappend bits 0
    } else {
      set digit [expr "0x[string index $digits $position]"]
      lappend bits [expr {($digit >> ($i % 4)) & 1}]
    }
  }
  return $bits
}

# Shifts the marker and then value, one bit a field, and returns the TDO bits
proc scan_bits {marker_bits value_bits} {
  set args {}
  foreach bit [concat $marker_bits $value_bits] {
    lappend args 1 $bit
  }
  set out {}
  foreach field [eval drscan hstap.tap $args] {
    lappend out [expr "0x$field & 1"]
  }
  return $out
}

# ---------------------------------------------------------------------------
# Registers after TRST
# ---------------------------------------------------------------------------
# code: width, value, bits checked (x for none)
set capture_reset [format 0x%08X [expr {(1024 << 12) | (2 << 8) | (1 << 2)}]]
set compare_reset 0x[string repeat F 256][string repeat 0 136]
set compare_care  0x[string repeat F 392]
array set expect [list \
  1 [list 32   0x11490001     0xFFFFFFFF] \
  2 [list 16   0x0000         0xFFFF] \
  3 [list 32   0x00000002     0xFFFFFFFF] \
  4 [list 32   0x00000000     0xFFFFFFFF] \
  5 [list 32   $capture_reset 0xFFFFFFFF] \
  6 [list 64   0x0            0xE000000000000000] \
  7 [list 1568 $compare_reset $compare_care] \
]

init

# ---------------------------------------------------------------------------
# IDCODE
# ---------------------------------------------------------------------------
irscan hstap.tap 0x1
set idcode [drscan hstap.tap 32 0]
if {[expr "0x$idcode"] != 0x11490001} {
  fail "IDCODE read 0x$idcode, expected 0x11490001"
}

# ---------------------------------------------------------------------------
# Every instruction: length and value of its data register
# ---------------------------------------------------------------------------
# The marker goes in first, so it leaves after exactly the register length,
# and the register is left holding the value shifted in behind it.
set marker_bits [hex_bits 0xA5 8]
for {set code 0} {$code < 16} {incr code} {
  if {[info exists expect($code)]} {
    lassign $expect($code) width value care
  } else {
    lassign {1 0x0 0x1} width value care
  }
  set value_bits [hex_bits $value $width]
  set care_bits  [hex_bits $care $width]
  irscan hstap.tap $code
  set out [scan_bits $marker_bits $value_bits]

  set wrong 0
  for {set i 0} {$i < $width} {incr i} {
    if {[lindex $care_bits $i] && [lindex $out $i] != [lindex $value_bits $i]} {
      incr wrong
    }
  }
  if {$wrong > 0} {
    fail "instruction $code: $wrong of $width captured bits differ"
  }
  if {[lrange $out $width end] ne $marker_bits} {
    fail "instruction $code: data register is not $width bits long"
  }
}

# IDCODE again after the walk
irscan hstap.tap 0x1
set idcode [drscan hstap.tap 32 0]
if {[expr "0x$idcode"] != 0x11490001} {
  fail "IDCODE read 0x$idcode after the walk"
}

if {$failures == 0} {
  echo "WALK PASS"
} else {
  echo "WALK FAIL $failures"
}
shutdown
