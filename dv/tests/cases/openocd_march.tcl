# Raw March C- on every group through the access network: REG_ACCESS behind the access SIB for the
# register accesses, then every collar result in one scan. The simulation checks what the script
# reads against the reference model; the script checks the protocol and prints AMB PASS with the
# results it read.
init

proc amb_fail {message} {
  echo "AMB FAIL $message"
  shutdown error
  error $message
}

proc amb_value {text} {
  if {[string match 0x* $text]} {
    return [expr {$text}]
  }
  return [expr "0x$text"]
}

# NETWORK with every SIB closed after init, so the first scan is the three root SIBs (collar,
# status, access from the TDO side). This one opens the access SIB.
proc amb_open_access {} {
  irscan amb.tap 0xa
  set roots [amb_value [drscan amb.tap 3 0x4]]
  if {$roots != 0} {
    amb_fail [format "root SIBs capture 0x%x after init, expected all closed" $roots]
  }
}

# One register access through the 61-bit path: the three root SIBs (access kept open), then
# REG_ACCESS with start, key 0x4B, write, address and data. The start is shifted in two parts: the
# first ends in Pause-DR, and the second goes on from there through Exit2-DR and Shift-DR without
# a capture. Each poll waits in Pause-DR and reaches Update-DR through Exit2-DR by an explicit
# path. Every access loads NETWORK again, which waits in Pause-IR and leaves the SIBs as they are.
proc amb_access {write addr data} {
  irscan amb.tap 0xa -endstate IRPAUSE
  drscan amb.tap 3 0x4 1 1 8 0x4b 1 $write 16 $addr -endstate DRPAUSE
  drscan amb.tap 32 $data
  for {set poll 0} {$poll < 500} {incr poll} {
    set capture [drscan amb.tap 3 0x4 1 0 1 0 2 0 22 0 32 0 -endstate DRPAUSE]
    pathmove DRPAUSE DREXIT2 DRUPDATE IDLE
    set roots [amb_value [lindex $capture 0]]
    if {$roots != 4} {
      amb_fail [format "root SIBs capture 0x%x in an access scan, expected 0x4" $roots]
    }
    if {[amb_value [lindex $capture 4]] != 0} {
      amb_fail [format "REG_ACCESS bits 25:4 capture 0x%x" [amb_value [lindex $capture 4]]]
    }
    if {[amb_value [lindex $capture 1]]} {
      set error_bit [amb_value [lindex $capture 2]]
      set flags [amb_value [lindex $capture 3]]
      if {$error_bit || $flags} {
        amb_fail [format "access to 0x%04x: error %d, rejected and lost 0x%x" $addr $error_bit $flags]
      }
      return [amb_value [lindex $capture 5]]
    }
  }
  amb_fail [format "access to 0x%04x never ready" $addr]
}

# IDCODE, left in Pause-DR and taken to Run-Test/Idle by runtest
irscan amb.tap 0x2
set idcode [amb_value [drscan amb.tap 32 0 -endstate DRPAUSE]]
runtest 2
if {$idcode != 0x1a3b1001} {
  amb_fail [format "IDCODE 0x%08x" $idcode]
}
amb_open_access
set id [amb_access 0 0x0000 0]
if {$id != 0x414d4201} {
  amb_fail [format "ID register 0x%08x" $id]
}
set info [amb_access 0 0x0004 0]
set collars [expr {$info & 0x7f}]
set groups [expr {($info >> 12) & 0xf}]

# Every group enabled with March C- in raw mode; then RUN
for {set g 0} {$g < $groups} {incr g} {
  amb_access 1 [expr {0x0100 + 8 * $g}] 0x101
}
amb_access 1 0x0008 1
set status 0
for {set poll 0} {$poll < 2000} {incr poll} {
  set status [amb_access 0 0x000c 0]
  if {($status & 2) && !($status & 1)} {
    break
  }
}
if {!($status & 2) || ($status & 1)} {
  amb_fail [format "run not done, STATUS 0x%08x" $status]
}

# COLLAR_STATUS bits 3:0 of every collar over REG_ACCESS
set statuses {}
for {set c 0} {$c < $collars} {incr c} {
  lappend statuses [format %x [expr {[amb_access 0 [expr {0x300 + 4 * $c}] 0] & 0xf}]]
}

# Collar segment: the first scan closes the access SIB and opens the collar SIB (its REG_ACCESS
# capture shows nothing held), the second opens every bank SIB, the third every collar SIB
set banks [expr {($collars + 7) / 8}]
set capture [drscan amb.tap 3 0x1 1 0 8 0 1 0 16 0 32 0]
if {[amb_value [lindex $capture 0]] != 4 || [amb_value [lindex $capture 1]] != 0} {
  amb_fail [format "closing scan captures root SIBs 0x%x, ready %d" \
    [amb_value [lindex $capture 0]] [amb_value [lindex $capture 1]]]
}
set fields [list 1 1]
for {set b 0} {$b < $banks} {incr b} {
  lappend fields 1 1
}
lappend fields 1 0 1 0
set capture [drscan amb.tap {*}$fields]
if {[amb_value [lindex $capture 0]] != 1} {
  amb_fail "collar SIB captures closed after it was opened"
}
for {set b 0} {$b < $banks} {incr b} {
  if {[amb_value [lindex $capture [expr {1 + $b}]]] != 0} {
    amb_fail "bank SIB $b captures open before it was opened"
  }
}
set fields [list 1 1]
for {set b 0} {$b < $banks} {incr b} {
  lappend fields 1 1
  for {set c [expr {8 * $b}]} {$c < $collars && $c < 8 * $b + 8} {incr c} {
    lappend fields 1 1
  }
}
lappend fields 1 0 1 0
drscan amb.tap {*}$fields

# Every result in one scan of 3 + banks + 5 x collars bits
set fields [list 1 1]
set index {}
for {set b 0} {$b < $banks} {incr b} {
  lappend fields 1 1
  for {set c [expr {8 * $b}]} {$c < $collars && $c < 8 * $b + 8} {incr c} {
    lappend fields 1 1
    lappend index [expr {[llength $fields] / 2}]
    lappend fields 4 0
  }
}
lappend fields 1 0 1 0
set capture [drscan amb.tap {*}$fields]
set results {}
for {set c 0} {$c < $collars} {incr c} {
  lappend results [format %x [amb_value [lindex $capture [lindex $index $c]]]]
}

echo [format "AMB PASS IDCODE 0x%08x, STATUS 0x%08x, %d collars, COLLAR_STATUS %s, network %s" \
  $idcode $status $collars [join $statuses ""] [join $results ""]]
shutdown
