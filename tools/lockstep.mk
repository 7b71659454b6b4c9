# lockstep comparator: elaboration check and synthesis of ep_lockstep, as for
# the other blocks; it has no RAM macro, so the standard cells alone are read

LS_ELAB_CMD = gatesyn lint --top ep_lockstep --rules chip --no-latches --check-all \
  -I rtl/common/pkg -F rtl/ep_lockstep.f

LS_SYNTH_DIR := build/ls-synth
LS_SYNTH_LIBS := $(IHP_STDCELL)/lib/sg13g2_stdcell_slow_1p08V_125C.lib
LS_SYNTH_LEFS := $(IHP_STDCELL)/lef/sg13g2_tech.lef $(IHP_STDCELL)/lef/sg13g2_stdcell.lef
LS_SYNTH_CMD = SYNTH_TOP=ep_lockstep SYNTH_OUT=$(LS_SYNTH_DIR) SYNTH_THREADS=$(NPROC) \
  SYNTH_LIBS="$(LS_SYNTH_LIBS)" SYNTH_LEFS="$(LS_SYNTH_LEFS)" SYNTH_FIGURES="$(SYNTH_FIGURES)" \
  SYNTH_SDC=syn/ep_lockstep.sdc SYNTH_INCLUDE=rtl/common/pkg SYNTH_FILELIST=rtl/ep_lockstep.f \
  gatesyn tools/synth.tcl
