# Curassow-SLS

BUILD     ?= build
BUILDS    := default reduced smallest largest two_ports two_reducers three_reducers \
             twelve_reducers sixteen_reducers reads64 reads128
TRAIN_BUILDS := train_default train_reduced train_smallest train_largest
RTL_F     := rtl/cur_sls_infer.f
TRAIN_F   := rtl/cur_sls_train.f
VENV      := $(BUILD)/venv
PY        := $(VENV)/bin/python
PY_PKGS   := numpy==2.4.6 ml-dtypes==0.7.0 softfloatpy==1.2.3.post1

# Builds that a plain make synth and make pnr cover. SYNTH_TOP or PNR_BUILD on the command line
# names a single one.
ifndef SYNTH_TOPS
SYNTH_TOPS := $(or $(SYNTH_TOP),cur_build_default cur_build_train_default)
endif
ifndef PNR_BUILDS
PNR_BUILDS := $(or $(PNR_BUILD),reduced train_reduced)
endif

include tools/tools.mk
include tools/signoff.mk

# Units whose mutants run in CI: those whose own tests pass
MUTANT_UNITS ?= regs idx split gather rob reduce arith merge post out update cache

.PHONY: all lint lint-verilator lint-slang test elab coverage formal deep-bag deep-bag-top mutants planted model synth \
        lint-units elab-units synth-top pnr pnr-unit pnr-synth pnr-layout pnr-flow pnr-eq pnr-report signoff signoff-eq signoff-gls print-sim print-tools clean

all: lint test elab

$(PY):
	python3 -m venv $(VENV)
	$(VENV)/bin/pip install --quiet $(PY_PKGS)

# File list of a build: the training top for train_* builds
build_f = $(if $(filter train_%,$(1)),$(TRAIN_F),$(RTL_F))

# Lint each shipped build, several builds at once
ALL_BUILDS := $(BUILDS) $(TRAIN_BUILDS)
CHECK_JOBS ?= $(shell n=$$(nproc); [ $$n -gt 4 ] && n=4; echo $$n)

# Both linters on one build per job, so that each build is read once per stage
lint:
	@$(MAKE) -s -j$(CHECK_JOBS) $(addprefix lint-build-,$(ALL_BUILDS)) $(addprefix lint-units-,$(UNIT_GROUPS))

lint-build-%:
	@$(MAKE) -s lint-verilator-$* lint-slang-$*

lint-verilator:
	@$(MAKE) -s -j$(CHECK_JOBS) $(addprefix lint-verilator-,$(ALL_BUILDS)) \
	  $(addprefix lint-verilator-units-,$(UNIT_GROUPS))

lint-slang:
	@$(MAKE) -s -j$(CHECK_JOBS) $(addprefix lint-slang-,$(ALL_BUILDS)) $(addprefix lint-slang-units-,$(UNIT_GROUPS))

# Lint at -O0, because Verilator's lint still converts the whole design to C++, and the
# optimizations it then skips raise no warning but took about half of its time
lint-verilator-%:
	@echo "lint: verilator $*"
	@verilator --lint-only -Wall -O0 --top-module cur_build_$* rtl/lint/waivers.vlt \
	  -f $(call build_f,$*) syn/builds/cur_build_$*.sv

# slang fails on any warning, as the wrappers' run does
lint-slang-%:
	@echo "lint: slang $*"
	@slang --quiet -Werror --top cur_build_$* -f $(call build_f,$*) syn/builds/cur_build_$*.sv

# Unit wrappers of the reduced builds, grouped by the file list that layout reads them with,
# and the three wrappers that no unit list names. The units that the training build shares with
# the inference build are read once, in the first.
UNIT_GROUPS        := reduced train_reduced
UNITS_reduced       = $(sort $(filter-out train_%,$(PNR_UNITS_reduced) $(PNR_UNITS_train_reduced)) cache_default)
UNITS_train_reduced = $(filter train_%,$(PNR_UNITS_train_reduced)) train_update train_update_row
UNITS               = $(foreach group,$(UNIT_GROUPS),$(UNITS_$(group)))
unit_files          = $(patsubst %,syn/units/cur_unit_%.sv,$(UNITS_$(1)))

lint-units:
	@$(MAKE) -s -j$(CHECK_JOBS) $(addprefix lint-units-,$(UNIT_GROUPS))

lint-units-%:
	@$(MAKE) -s lint-verilator-units-$* lint-slang-units-$*

# Read every wrapper of a group in one run, under a generated top that leaves their ports open,
# because Verilator takes a single top. Open pins and undriven outputs are still reported in the
# wrapper, and a package parameter counts as unused only if no unit of the group reads it.
lint-verilator-units-%:
	@echo "lint: verilator units of $*"
	@mkdir -p $(BUILD)/lint
	@{ echo 'module cur_units_$*;'; \
	   $(foreach unit,$(UNITS_$*),echo '  cur_unit_$(unit) u_$(unit) ();';) \
	   echo 'endmodule'; } > $(BUILD)/lint/cur_units_$*.sv
	@verilator --lint-only -Wall -O0 --top-module cur_units_$* rtl/lint/waivers.vlt \
	  -f $(call build_f,$*) $(call unit_files,$*) $(BUILD)/lint/cur_units_$*.sv

# slang takes each wrapper as a top. Its warnings fail here, with undriven outputs and unread
# inputs turned on.
lint-slang-units-%:
	@echo "lint: slang units of $*"
	@slang --quiet -Werror -Wundriven-port -Wunused-port $(foreach unit,$(UNITS_$*),--top cur_unit_$(unit)) \
	  -f $(call build_f,$*) $(call unit_files,$*)

# Self-checking unit and top-level tests
test: $(PY)
	CUR_SIM='$(SIM_CMD)' CUR_SIM_RANDOM_INIT='$(SIM_RANDOM_INIT)' CUR_SIM_SLOW_MARK='$(SIM_SLOW_MARK)' \
	  $(PY) dv/run_tests.py $(TEST_ARGS)

# Elaboration checks: latches, loops, undriven and multiply driven nets
elab:
	@$(MAKE) -s -j$(CHECK_JOBS) $(addprefix elab-,$(ALL_BUILDS)) $(addprefix elab-unit-,$(UNITS))

elab-%:
	@echo "elab: $*"
	@mkdir -p $(BUILD)
	@$(ELAB_CMD) --top cur_build_$* -f $(call build_f,$*) syn/builds/cur_build_$*.sv > $(BUILD)/elab_$*.log 2>&1 \
	  || { cat $(BUILD)/elab_$*.log; exit 1; }

# Each wrapper has a run of its own (see ELAB_CMD)
elab-units:
	@$(MAKE) -s -j$(CHECK_JOBS) $(addprefix elab-unit-,$(UNITS))

elab-units-%:
	@$(MAKE) -s -j$(CHECK_JOBS) $(addprefix elab-unit-,$(UNITS_$*))

elab-unit-%:
	@echo "elab: unit $*"
	@mkdir -p $(BUILD)
	@$(ELAB_CMD) --top cur_unit_$* -f $(call build_f,$*) syn/units/cur_unit_$*.sv > $(BUILD)/elab_unit_$*.log 2>&1 \
	  || { cat $(BUILD)/elab_unit_$*.log; exit 1; }

# Line, branch and cover point coverage of the top-level tests
coverage: $(PY)
	PY=$(PY) $(if $(COV_JOBS),COV_JOBS=$(COV_JOBS)) bash dv/coverage/run.sh

# Formal proofs at small sizes
formal:
	$(if $(FORMAL_JOBS),FORMAL_JOBS=$(FORMAL_JOBS)) bash formal/run.sh

# Merge unit run of one bag of 2^24 indices
deep-bag:
	BUILD=$(BUILD) bash dv/unit/merge/deep_bag.sh

# Top-level run of one bag of 2^24 indices on the smallest build, outside CI
deep-bag-top: $(PY)
	CUR_SIM='$(SIM_CMD)' CUR_SIM_SLOW_MARK='$(SIM_SLOW_MARK)' $(PY) dv/run_tests.py --outside-ci --no-unit \
	  --only deep_bag_top $(TEST_ARGS)

# One-line RTL faults on copies of the tree
mutants: $(PY)
	MUTANT_UNITS='$(MUTANT_UNITS)' $(if $(MUTANT_JOBS),MUTANT_JOBS=$(MUTANT_JOBS)) bash dv/mutants/run.sh

# Deliberate test bugs of dv/mutants/planted.tsv, each on a copy of the tree (outside CI)
PLANTED_IDS ?= all

planted: $(PY)
	MUTANT_TABLE=dv/mutants/planted.tsv MUTANT_WORK=build/planted MUTANT_IDS='$(PLANTED_IDS)' \
	  MUTANT_UNITS=all bash dv/mutants/run.sh

print-sim:
	@echo '$(SIM_CMD)'

# Commands of the flow's own tools that the checks run
print-tools:
	@echo '$(firstword $(SIM_CMD)) $(firstword $(ELAB_CMD)) $(EQCHECK)'

# Ordering models, outside CI
model:
	bash model/run.sh

# Synthesis of the full-size builds at the stated clock, one build at a time; a build that misses
# stops none of the others
synth:
	@status=0; for top in $(SYNTH_TOPS); do \
	  $(MAKE) --no-print-directory synth-top SYNTH_TOP=$$top || status=1; \
	done; \
	exit $$status

synth-top:
	$(SYNTH_RUN)

# Units of each build that are laid out one at a time, each from syn/units/cur_unit_<unit>.sv.
# The training build shares the inference build's netlists of the units that do not read the
# training flag of the configuration.
PNR_UNITS_reduced       := glue regs idx split gather rob cache unpack reduce merge post out_stream \
                           core_merge
PNR_UNITS_train_reduced := glue split gather rob cache unpack reduce merge post train_regs train_idx \
                           train_out_axi train_update_front train_update_adagrad train_update_grad \
                           train_update_sum train_update_row_ctl train_update_lanes \
                           train_update_read train_update_write train_update_hazard train_update_rows \
                           train_update_job core_merge

# Every unit of PNR_BUILDS, each laid out once
unique    = $(if $(1),$(firstword $(1)) $(call unique,$(filter-out $(firstword $(1)),$(1))))
PNR_UNITS ?= $(call unique,$(foreach build,$(PNR_BUILDS),$(PNR_UNITS_$(build))))

# Layouts that run at once, each on PNR_THREADS threads
PNR_JOBS ?= 2

# Layout of every unit, and synthesis of each whole build for the report, outside CI. A failed
# unit stops none of the others, and the run ends with the report of each build.
PNR_UNIT_JOBS  = $(addprefix pnr-unit-,$(PNR_UNITS))
PNR_WHOLE_JOBS = $(addprefix pnr-whole-,$(PNR_BUILDS))

pnr:
	@if [ -n "$(filter-out file,$(origin PNR_OUT) $(origin PNR_TOP) $(origin PNR_SIGNOFF))" ]; then \
	  echo "pnr: PNR_OUT, PNR_TOP and PNR_SIGNOFF name a single unit, so set them for make pnr-unit"; \
	  exit 2; \
	fi
	@status=0; \
	$(MAKE) --no-print-directory -k -j$(PNR_JOBS) $(PNR_WHOLE_JOBS) $(PNR_UNIT_JOBS) || status=1; \
	for build in $(PNR_BUILDS); do \
	  $(MAKE) --no-print-directory pnr-report PNR_BUILD=$$build || status=1; \
	done; \
	exit $$status

# Static pattern rules, since make looks for no pattern rule for a phony target
.PHONY: $(PNR_UNIT_JOBS) $(PNR_WHOLE_JOBS)
$(PNR_UNIT_JOBS) $(PNR_WHOLE_JOBS): SHELL := bash

# Run each unit's steps and the flow's own make one at a time, without the keep-going of the
# jobs around them, because the flow's stages leave some of their outputs as side effects that a
# parallel make looks for too early. Label each line, since two units run at once.
$(PNR_UNIT_JOBS): pnr-unit-%:
	@$(MAKE) -j1 -S --no-print-directory pnr-unit PNR_UNIT=$* 2>&1 | \
	  sed -u -e '/-j1 forced in submake/d' -e 's/^/$*: /'; \
	  exit $${PIPESTATUS[0]}

$(PNR_WHOLE_JOBS): pnr-whole-%:
	@echo "pnr: synthesis of cur_build_$*, log in $(BUILD)/syn/cur_build_$*/synth.log"
	@$(MAKE) --no-print-directory synth-top SYNTH_TOP=cur_build_$* SYNTH_THREADS=$(PNR_THREADS) \
	  > /dev/null 2>&1; status=$$?; \
	  sed 's/^/cur_build_$*: /' $(BUILD)/syn/cur_build_$*/summary.txt; \
	  [ $$status = 0 ] || echo "cur_build_$*: synthesis failed"; \
	  exit $$status

# Clear the unit's last results first, so that the report never reads a run that failed early
pnr-unit:
	@rm -rf $(PNR_OUT)/reports $(PNR_OUT)/$(PNR_TOP)_routed.v $(PNR_OUT)/$(PNR_TOP)_routed.def
	@$(MAKE) --no-print-directory pnr-synth
	@$(MAKE) --no-print-directory pnr-layout
	@$(MAKE) --no-print-directory pnr-eq

pnr-synth:
	@echo "pnr: synthesis of $(PNR_TOP)"
	@$(PNR_SYNTH_RUN)

# The wrapper holds the whole flow step, so that a lock also covers the clean start. The last
# proof goes first, since it is of the netlist that this run replaces.
pnr-layout:
	@echo "pnr: layout of $(PNR_TOP), log in $(PNR_OUT)/flow.log"
	@rm -rf $(PNR_SIGNOFF)
	@$(PNR_WRAP) $(MAKE) --no-print-directory pnr-flow
	@$(PNR_COPY_RUN)

pnr-flow:
	@$(PNR_FLOW_RUN)

# Equivalence of the routed netlist of one unit with its RTL
pnr-eq:
	@$(MAKE) --no-print-directory signoff-eq $(PNR_EQ_ARGS)

pnr-report:
	@$(PNR_REPORT_RUN)

# Sign-off of one netlist: equivalence with its RTL and the gate-level run from X
SIGNOFF_TOP     ?= cur_build_reduced
SIGNOFF_STAGE   ?= synth
SIGNOFF_NETLIST ?= $(BUILD)/syn/$(SIGNOFF_TOP)/$(SIGNOFF_TOP).v
SIGNOFF_HINTS   ?= $(BUILD)/syn/$(SIGNOFF_TOP)/stages
SIGNOFF_OUT     ?= $(BUILD)/signoff/$(SIGNOFF_TOP)/$(SIGNOFF_STAGE)
GLS_CELLS       ?= $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v) \
                   $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v
SIGNOFF_ARGS     = $(SIGNOFF_TOP) $(SIGNOFF_NETLIST) $(SIGNOFF_OUT) $(SIGNOFF_HINTS)
SIGNOFF_RUN      = $(SIGNOFF_TOOLS_ENV) PY=$(abspath $(PY)) CUR_CELLS='$(GLS_CELLS)' \
                   CUR_WALL_LIMIT=$(GLS_TIMEOUT) bash syn/pnr/signoff.sh
GLS_TIMEOUT     ?= 7200

# Both checks run side by side, and the result fails unless both pass
signoff: $(PY)
	@$(SIGNOFF_RUN) equivalence $(SIGNOFF_ARGS) & \
	  $(SIGNOFF_RUN) gate-level $(SIGNOFF_ARGS); \
	  wait; \
	  $(SIGNOFF_RUN) result $(SIGNOFF_ARGS)

signoff-eq:
	@$(SIGNOFF_RUN) equivalence $(SIGNOFF_ARGS)

signoff-gls: $(PY)
	@$(SIGNOFF_RUN) gate-level $(SIGNOFF_ARGS)

clean:
	rm -rf $(BUILD)
