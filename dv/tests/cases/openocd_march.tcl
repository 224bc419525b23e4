# March C- on the minimum build through REG_ACCESS scans; prints AMB PASS when every check holds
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

# One register access: start, then capture-only scans until the result shows. The instruction
# waits in Pause-IR. The start is shifted in two parts: the first ends in Pause-DR, and the second
# goes on from there through Exit2-DR and Shift-DR without a capture. Each poll waits in Pause-DR
# and reaches Update-DR through Exit2-DR by an explicit path.
proc amb_access {write addr data} {
  irscan amb.tap 0x8 -endstate IRPAUSE
  drscan amb.tap 1 1 1 $write 16 $addr -endstate DRPAUSE
  drscan amb.tap 32 $data
  for {set poll 0} {$poll < 500} {incr poll} {
    set capture [drscan amb.tap 1 0 1 0 16 0 32 0 -endstate DRPAUSE]
    pathmove DRPAUSE DREXIT2 DRUPDATE IDLE
    if {[amb_value [lindex $capture 0]]} {
      set error_bit [amb_value [lindex $capture 1]]
      set flags [amb_value [lindex $capture 2]]
      if {$error_bit || ($flags & 3)} {
        amb_fail [format "access to 0x%04x: error %d, rejected and lost 0x%x" $addr $error_bit $flags]
      }
      return [amb_value [lindex $capture 3]]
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
set id [amb_access 0 0x0000 0]
if {$id != 0x414d4201} {
  amb_fail [format "ID register 0x%08x" $id]
}

# Group 0: enabled, March C-, repaired mode; then RUN
amb_access 1 0x0100 0x201
amb_access 1 0x0008 1
set status 0
for {set poll 0} {$poll < 200} {incr poll} {
  set status [amb_access 0 0x000c 0]
  if {($status & 2) && !($status & 1)} {
    break
  }
}
if {!($status & 2) || ($status & 1)} {
  amb_fail [format "run not done, STATUS 0x%08x" $status]
}
if {!($status & 4)} {
  amb_fail [format "March C- did not pass, STATUS 0x%08x" $status]
}

# Group state PASS, ten operations per word on the 64-word collar, nothing in the FIFO
set group [amb_access 0 0x0140 0]
if {($group & 7) != 3} {
  amb_fail [format "GROUP_STATUS 0x%08x" $group]
}
set ops [amb_access 0 0x400c 0]
if {$ops != 640} {
  amb_fail "OP_COUNT $ops, expected 640"
}
set fifo [amb_access 0 0x0800 0]
if {$fifo != 0x100} {
  amb_fail [format "FIFO_STATUS 0x%08x" $fifo]
}

echo [format "AMB PASS IDCODE 0x%08x, March C- passed with %d operations" $idcode $ops]
shutdown
