# Recovery and removal checks are left out up to the clock tree step, which
# follows the buffering of the reset net. Unbuffered, its fanout of several
# thousand registers would dominate the slack seen by repair and by
# timing-driven placement. A step's SDC may carry the setting on, so the
# clock tree step sets it back explicitly.
set ::sta_recovery_removal_checks_enabled 0
puts "recovery and removal checks off"
