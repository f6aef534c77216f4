# Sign-off commands: equivalence of a netlist with its RTL, and the netlist in the simulator

# Simulator for a netlist from X; the cell models' specify blocks are left out
GLS_THREADS ?= 1
GLS_SIM_CMD ?= poppy sim -f {files} --top {top} {defines} {plusargs} --seed {seed} -nospecify --threads $(GLS_THREADS)

# Reference of the RTL with the macros as boxes; signoff.sh fills in {top}, {out} and {files}
EQ_LIB_DIR ?= $(FLOW_HOME)/platforms/asap7/lib/NLDM
EQ_MACROS  ?= fakeram7_64x256 fakeram7_256x256 fakeram7_256x32 \
              fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64
EQ_REF_CMD ?= gatesyn ref --top {top} -D CUR_MACROS --threads 3 \
              $(foreach m,$(EQ_MACROS),--lib $(EQ_LIB_DIR)/$(m).lib) \
              --findings {out}.findings -o {out} {files}

# Cells of the netlist at the slow corner, as in synthesis, and the macros
EQ_CELL_LIBS ?= asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
                asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
                asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz $(addsuffix .lib,$(EQ_MACROS))
EQ_LIBS    = $(subst $(eval) ,$(comma) ,$(foreach l,$(EQ_CELL_LIBS),'$(EQ_LIB_DIR)/$(l)'))
comma     := ,

# Proof of one netlist in its own folder, with the job of tools/eq_job.yaml
EQ_RUN_CMD ?= eqcheck --config job.yaml
EQ_JOB     ?= tools/eq_job.yaml
EQ_BUDGET  ?= 3600
EQ_THREADS ?= 2

# Memory budget of the proof in GB; empty leaves it unbounded
EQ_MEMORY  ?=

SIGNOFF_TOOLS_ENV = CUR_EQ_REF='$(EQ_REF_CMD)' CUR_EQ_RUN='$(EQ_RUN_CMD)' CUR_EQ_JOB='$(EQ_JOB)' \
                    CUR_EQ_LIBS="$(EQ_LIBS)" CUR_EQ_BUDGET='$(EQ_BUDGET)' \
                    CUR_EQ_THREADS='$(EQ_THREADS)' CUR_EQ_MEMORY='$(EQ_MEMORY)' CUR_SIM='$(GLS_SIM_CMD)'

# Library folder, macros and libraries of the proof, for the mutant equivalence script
print-eq-libs:
	@echo '$(EQ_LIB_DIR)'
	@echo '$(EQ_MACROS)'
	@echo '$(EQ_CELL_LIBS)'
