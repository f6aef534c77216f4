# Tool commands of the team's flow (simulator, synthesis, layout, equivalence)

# Simulator: placeholders are filled in by dv/run_tests.py and the unit test scripts.
# Run without a build thread, because with one poppy keeps a second thread busy for the whole
# run, even on a cached image, and a test then takes about twice the processor time. The cache
# keeps each build's compiled image. Every option here is part of the cache key, so keep them
# the same for all tests of a build.
SIM_CMD  ?= poppy sim -f {files} --top {top} {defines} {plusargs} --seed {seed} --threads 1 --build-threads 0 --cache {cache}

# File that poppy leaves beside an image in its cache once it has given up the image's fast
# form. Every later run of that image takes about twice the processor time, so the runner
# deletes a marked image and the next run builds it again.
SIM_SLOW_MARK ?= *.slow

# Extra simulator options for a run from a random two-state initial state of the design
SIM_RANDOM_INIT ?= --two-state=random:{seed} --two-state-module {dut}

# Elaboration check on the RTL. gatesyn lint elaborates every --top it is given but checks the
# drivers and loops of the first alone, so each unit wrapper is checked in a run of its own.
ELAB_CMD ?= gatesyn lint --rules chip --no-latches

# Synthesis, layout and equivalence
SYNTH    ?= gatesyn
PNR_EXE  ?= laypnr
EQCHECK  ?= eqcheck

# Synthesis of one shipped build at the slow corner; passes only when the clock is met
SYNTH_TOP ?= cur_build_default
SYNTH_SOURCES ?= syn/builds/$(SYNTH_TOP).sv
SYNTH_F ?= $(if $(filter cur_build_train_%,$(SYNTH_TOP)),$(TRAIN_F),$(RTL_F))
SYNTH_OUT ?= $(BUILD)/syn/$(SYNTH_TOP)

# End the summary with whether the run passed, so that no report takes a failed run's figures
SYNTH_RUN = mkdir -p $(SYNTH_OUT) && rm -f $(SYNTH_OUT)/summary.txt && { $(SYNTH_CHECKS); }; \
  status=$$?; echo "passed $$([ $$status = 0 ] && echo 1 || echo 0)" >> $(SYNTH_OUT)/summary.txt; \
  exit $$status
SYNTH_CHECKS = { $(SYNTH) tools/synth.tcl $(SYNTH_TOP) $(SYNTH_F) $(SYNTH_OUT) $(SYNTH_SOURCES) 2>&1; echo $$? > $(SYNTH_OUT)/status; } | tee $(SYNTH_OUT)/synth.log && \
  $(SYNTH_SUMMARY_RUN) && test "$$(cat $(SYNTH_OUT)/status)" = 0 && \
  if grep 'SDC-002' $(SYNTH_OUT)/synth.log; then echo "synth: $(SYNTH_TOP) did not run every constraint"; false; fi && \
  grep -q 'FLOW-040.* is met ' $(SYNTH_OUT)/synth.log

# Cells, registers and slack of the estimate, for the layout report; a miss is a negative slack
SYNTH_SUMMARY_RUN = sed -n -E 's/.*FLOW-040\] ([0-9]+) cells, ([0-9]+) of them registers.* (is met with|missed by) ([0-9.]+) ps.*/cells \1\nregisters \2\n\3 \4/p' \
  $(SYNTH_OUT)/synth.log | sed -e 's/^is met with /slack /' -e 's/^missed by /slack -/' > $(SYNTH_OUT)/summary.txt

include tools/pnr.mk
