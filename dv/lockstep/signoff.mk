# lockstep comparator layout, equivalence and gate-level runs, all outside CI

include syn/ls_signoff.mk
include dv/lockstep/gate.mk
