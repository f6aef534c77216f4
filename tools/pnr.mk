# Layout of one unit of a shipped build: synthesis, then the stock flow scripts on the router

PNR_BUILD   ?= reduced
PNR_UNIT    ?= rob
PNR_TOP     ?= cur_unit_$(PNR_UNIT)
PNR_SOURCES ?= syn/units/$(PNR_TOP).sv
PNR_F       ?= $(if $(filter cur_unit_train_%,$(PNR_TOP)),$(TRAIN_F),$(RTL_F))
PNR_OUT     ?= $(BUILD)/pnr/$(PNR_TOP)
PNR_CONFIG  ?= syn/pnr/config.mk
PNR_TARGET  ?= finish
PNR_THREADS ?= 3

# Late derate of synthesis alone, as room for what layout loses against the estimate
PNR_SYNTH_DERATE ?= 1.05

# Command put in front of the flow step, such as a lock and a core mask
PNR_WRAP ?=

PNR_SYNTH_OUT   = $(PNR_OUT)/synth
PNR_NETLIST     = $(abspath $(PNR_SYNTH_OUT))/$(PNR_TOP).v
PNR_RESULTS     = $(abspath $(PNR_OUT))/results/asap7/$(PNR_TOP)/base
PNR_FLOW_VARS   = DESIGN_CONFIG=$(abspath $(PNR_CONFIG)) WORK_HOME=$(abspath $(PNR_OUT)) \
                  DESIGN_NAME=$(PNR_TOP) SYNTH_NETLIST_FILES=$(PNR_NETLIST) \
                  OPENROAD_EXE=$(shell command -v $(PNR_EXE)) NUM_CORES=$(PNR_THREADS) \
                  DETAILED_ROUTE_ARGS='$(PNR_ROUTE_ARGS)'

# Let the router move tracks to the RAM macros' M4 pins, which can lie between tracks
PNR_ROUTE_ARGS ?= -droute_end_iter 64 -verbose 1 -drc_report_iter_step 5 -spread_off_track

# Synthesis with the inner stages kept for the equivalence checker
PNR_SYNTH_RUN = rm -rf $(PNR_SYNTH_OUT) && mkdir -p $(PNR_SYNTH_OUT) && \
  { SYNTH_THREADS=$(PNR_THREADS) SYNTH_STAGES=$(PNR_SYNTH_OUT)/stages SYNTH_LATE_DERATE=$(PNR_SYNTH_DERATE) \
    $(SYNTH) tools/synth.tcl $(PNR_TOP) $(PNR_F) $(PNR_SYNTH_OUT) $(PNR_SOURCES) 2>&1; \
    echo $$? > $(PNR_SYNTH_OUT)/status; } > $(PNR_SYNTH_OUT)/synth.log && \
  grep 'FLOW-04[0246]' $(PNR_SYNTH_OUT)/synth.log; \
  test "$$(cat $(PNR_SYNTH_OUT)/status)" = 0 && \
  $(PNR_SDC_CHECK)

# Fail on a constraint that synthesis could not run, which gatesyn only warns of (SDC-002)
PNR_SDC_CHECK = if grep 'SDC-002' $(PNR_SYNTH_OUT)/synth.log; then \
  echo "pnr: synthesis of $(PNR_TOP) did not run every constraint"; false; fi

# Flow from a fresh results folder; -o keeps make from running the flow's own synthesis
PNR_FLOW_RUN = rm -rf $(addprefix $(abspath $(PNR_OUT))/,results logs reports objects) && \
  mkdir -p $(PNR_RESULTS) && \
  cp -p $(PNR_NETLIST) $(PNR_RESULTS)/1_2_yosys.v && \
  cp -p syn/constraints.sdc $(PNR_RESULTS)/1_2_yosys.sdc && \
  $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile $(PNR_FLOW_VARS) \
    -o $(PNR_RESULTS)/1_2_yosys.v -o $(PNR_RESULTS)/1_2_yosys.sdc $(PNR_TARGET) \
    > $(PNR_OUT)/flow.log 2>&1

# Routed netlist and layout at a fixed place for equivalence and pictures
PNR_COPY_RUN = cp $(PNR_RESULTS)/6_final.v $(PNR_OUT)/$(PNR_TOP)_routed.v && \
  cp $(PNR_RESULTS)/6_final.def $(PNR_OUT)/$(PNR_TOP)_routed.def

# Equivalence result of the routed netlist, written by the sign-off run
PNR_SIGNOFF ?= $(BUILD)/signoff/$(PNR_TOP)/routed
PNR_EQ_ARGS  = SIGNOFF_TOP=$(PNR_TOP) SIGNOFF_STAGE=routed SIGNOFF_OUT=$(PNR_SIGNOFF) \
               SIGNOFF_NETLIST=$(abspath $(PNR_OUT))/$(PNR_TOP)_routed.v \
               SIGNOFF_HINTS=$(abspath $(PNR_SYNTH_OUT))/stages

# One row per unit of the build, and the build's own synthesis beside their sum
PNR_REPORT_RUN = python3 syn/pnr/report.py --build $(PNR_BUILD) \
  --synth $(BUILD)/syn/cur_build_$(PNR_BUILD)/summary.txt \
  $(foreach unit,$(PNR_UNITS_$(PNR_BUILD)),$(unit) $(BUILD)/pnr/cur_unit_$(unit) \
    $(BUILD)/signoff/cur_unit_$(unit)/routed)
