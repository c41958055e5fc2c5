# commands of the simulator, the synthesis tool and the open lint tools
VERILATOR ?= verilator
SLANG ?= slang
SIM ?= poppy
SYN ?= gatesyn
VERILATOR_ROOT_DIR := $(shell $(VERILATOR) --getenv VERILATOR_ROOT 2>/dev/null)
DPI_INC := $(VERILATOR_ROOT_DIR)/include/vltstd

# DPI shared object of one suite: $(call dpi_rule,SUITE,C-FILES)
define dpi_rule
$(BUILD)/$(1)/dpi.so: $(2)
	@mkdir -p $$(dir $$@)
	$$(CC) -O2 -shared -fPIC -I$(DPI_INC) -o $$@ $(2) -llz4
endef

# one simulation run: $(call sim_cmd,BUILD-DIR,FILE-ARGS,TOP,DUT,SEED,PLUSARGS,PARAMS)
# Runs are single-threaded, because the test and mutant runners already keep every core busy with
# one run each. A build thread beside the run cost about 5 s of processor time per top-level run
# and never paid back, so the build runs in the simulation thread (--build-threads 0).
SIM_THREADS ?= 1
SIM_BUILD_THREADS ?= 0
sim_cmd = cd $(1) && $(SIM) sim --threads $(SIM_THREADS) --build-threads $(SIM_BUILD_THREADS) $(2) \
  -sv_lib $(abspath $(1))/dpi --top $(3) --seed $(5) \
  --two-state=random:$(5) --two-state-module $(4) $(addprefix -G,$(7)) +seed=$(5) $(6)

# lint and the design read of one top: $(call VERILATOR_LINT,TOP) FILES
VERILATOR_LINT = $(VERILATOR) --lint-only -Wall --top-module $(1) lint/verilator.vlt
SLANG_LINT = $(SLANG) --top $(1) -Wextra -Werror $(SLANG_WAIVERS)
ELAB_LINT = $(SYN) lint --top $(1) --rules chip --no-latches --blackbox jg_clk_gate \
  --clock clk_i --reset rst_ni
SYN_OURS = --ours

# synthesis at the slow ASAP7 corner
ASAP7_LIBS := $(FLOW_HOME)/platforms/asap7/lib/NLDM
SYN_CELL_LIBS = $(addprefix $(ASAP7_LIBS)/, \
  asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz \
  asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib)
SYN_MACRO_LIBS = $(addprefix $(ASAP7_LIBS)/, \
  $(addsuffix .lib,fakeram7_256x256 fakeram7_64x256 fakeram7_256x32 fakeram7_2048x39 fakeram7_128x64 \
  fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46))
SYN_LIBS = $(SYN_CELL_LIBS) $(SYN_MACRO_LIBS)
SYN_UNITS = u_ctl u_host_trk u_gbuf u_tag u_stt u_sba u_sec u_mem u_gen u_cmp u_dcmp

# one synthesis run: $(call syn_run,TOP,OUT-DIR,SOURCES)
syn_run = SYN_LIBS="$(SYN_LIBS)" SYN_UNITS="$(SYN_UNITS)" SYN_THREADS=$(JOBS) $(SYN) tools/synth.tcl $(1) syn/jg_top.sdc $(2) $(3) \
  > $(2).log 2>&1 || { tail -20 $(2).log; false; }

# layout of one unit under the OpenROAD flow scripts, with the layout tool in place of openroad
PNR_EXE ?= $(shell command -v laypnr)
pnr_flow = $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath syn/layout/config.mk) \
  DESIGN_NAME=$(1) DESIGN_NICKNAME=$(1) WORK_HOME=$(abspath $(BUILD)/pnr/$(1)) OPENROAD_EXE=$(PNR_EXE) \
  SYNTH_NETLIST_FILES=$(abspath $(BUILD)/pnr/$(1)/syn/$(1).v) NUM_CORES=$(JOBS)
pnr_netlist = $(BUILD)/pnr/$(1)/results/asap7/$(1)/base/6_final.v

# equivalence of a routed netlist with its RTL: $(call eq_run,TOP,WORK-DIR,NETLIST,STAGES,SOURCES)
# The units in EQ_TWO_PART are proved in two parts, the RTL against the synthesized netlist
# beside the stages and that netlist against the routed one with registers paired, because the
# single check of the decoder gave no answer within its budget. Where syn/layout holds a parts
# file of the unit, both are cut at the registers into those parts.
EQ_TWO_PART ?= jg_dcmp_layout
eq_parts = $(wildcard syn/layout/$(1).parts)
eq_run = SYN_LIBS="$(SYN_LIBS)" $(if $(filter $(1),$(EQ_TWO_PART)),EQ_SYN_NETLIST=$(dir $(4))$(1).v \
  $(if $(call eq_parts,$(1)),EQ_PARTS=$(call eq_parts,$(1)))) sh tools/equiv.sh $(1) $(2) $(3) $(4) $(5)

# a synthesized netlist in the simulator with the kit's cell models, from unknown values:
# $(call gate_sim_cmd,BUILD-DIR,FILE-ARGS,TOP,SEED,PLUSARGS)
ASAP7_CELL_MODELS = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/asap7sc7p5t_*_RVT_*.v)
gate_sim_cmd = cd $(1) && $(SIM) sim $(2) $(ASAP7_CELL_MODELS) -sv_lib $(abspath $(1))/dpi --top $(3) \
  --seed $(4) -nospecify +seed=$(4) $(5)
