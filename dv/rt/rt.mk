# remote terminal lint, elaboration, synthesis and tests, included from the repository root

RT_FILES := rtl/ep_rt.f
RT_LINT_TARGETS :=
RT_ELAB_TARGETS :=
RT_TEST_TARGETS :=

include dv/rt/build.mk
include dv/rt/tests.mk
include dv/rt/closure.mk
include dv/rt/mutants.mk
include dv/rt/coverage.mk
include syn/rt_signoff.mk dv/rt/gate.mk
include dv/rt/random.mk
