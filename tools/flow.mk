# Tool bindings: every command of the team's simulator and synthesis lives here.

SIM_TEST = tools/run_sim.sh
ELAB = gatesyn lint --top $(1) --rules chip --no-latches -f $(2)
# A parameter of the top module, added after $(ELAB): $(call TOP_PARAM,NAME,VALUE)
TOP_PARAM = -G $(1)=$(2)
SYNTH = gatesyn tools/synth.tcl

# Gate-level simulation: the cell models are library files, never tops.
GL_SIM = tools/run_gl.sh
GL_LIBRARY = $(addprefix -v ,$(1))

# Equivalence check of one netlist against the RTL:
# $(call EQUIV,RUN_DIR,TOP,NETLIST,STAGES,FILE_LIST,SOURCES)
EQUIV = tools/eqcheck.sh $(1) $(2) $(3) $(4) $(5) $(6)

# Synthesis of a small unit with the stages that the equivalence check reads:
# $(call EQ_TRIAL_SYNTH,TOP,NETLIST,STAGES,SDC,SOURCES)
EQ_TRIAL_LIB_DIR = $(FLOW_HOME)/platforms/asap7/lib/NLDM
EQ_TRIAL_LIBS = $(addprefix --lib $(EQ_TRIAL_LIB_DIR)/,asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz)
EQ_TRIAL_SYNTH = TMPDIR=/tmp gatesyn --top $(1) $(EQ_TRIAL_LIBS) --dont-use '*x1p*_ASAP7*' --dont-use '*xp*_ASAP7*' \
  --dont-use 'SDF*' --dont-use 'ICG*' \
  --sdc $(4) --same-polarity --threads 2 --stages $(3) -o $(2) $(5)
