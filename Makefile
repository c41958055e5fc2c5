BUILD ?= build
SEED ?= 1
JOBS ?= $(shell nproc)

include tools/tools.mk

RTL_F := rtl/jg_top.f
MACRO_MODELS := $(wildcard dv/models/*.sv)

# a cast written for every configuration is a no-op in some of them
SLANG_WAIVERS := -Wno-useless-cast

# test suites: file list, top, design under test, parameters, plusargs, extra DPI sources
CASES := $(abspath dv/tests/cases)
SUITES := top_full top_small top_one top_layout host_trk ctl dcmp_e4 dcmp_e1 cmp_e2 cmp_e1 stt sba sec mem mem_one tag gen gbuf sba_props sec_props trk_props

top_full_FILES := -F $(abspath rtl/jg_top.f) -F $(abspath dv/models/models.f) -F $(abspath dv/tb/tb.f)
top_full_TOP := jg_tb
top_full_DUT := jg_top
top_full_PLUS := +CORPUS_DIR=$(CASES)
top_full_DPI := $(wildcard dv/tb/*.c)
top_small_FILES := $(top_full_FILES) +define+JG_CFG_SMALL
top_small_TOP := jg_tb
top_small_DUT := jg_top
top_small_PLUS := $(top_full_PLUS)
top_small_DPI := $(top_full_DPI)
# full size with one DRAM channel, for the bandwidth comparison with two
top_one_FILES := $(top_full_FILES) +define+JG_CFG_ONE_CHANNEL
top_one_TOP := jg_tb
top_one_DUT := jg_top
top_one_PLUS := $(top_full_PLUS)
top_one_DPI := $(top_full_DPI)
# the layout configuration, for the figures that the layouts of the smaller units stand for
top_layout_FILES := $(top_full_FILES) +define+JG_CFG_LAYOUT
top_layout_TOP := jg_tb
top_layout_DUT := jg_top
top_layout_PLUS := $(top_full_PLUS)
top_layout_DPI := $(top_full_DPI)

host_trk_FILES := -F $(abspath dv/host_trk/host_trk.f)
host_trk_TOP := jg_host_trk_tb
host_trk_DUT := jg_host_trk
ctl_FILES := -F $(abspath dv/ctl/ctl.f)
ctl_TOP := jg_ctl_tb
ctl_DUT := jg_ctl

dcmp_e4_FILES := -F $(abspath dv/dcmp/tb_dcmp.f)
dcmp_e4_TOP := tb_dcmp
dcmp_e4_DUT := jg_dcmp
dcmp_e4_PARAMS := Engines=4
dcmp_e4_PLUS := +CORPUS_DIR=$(CASES)
dcmp_e1_FILES := $(dcmp_e4_FILES)
dcmp_e1_TOP := tb_dcmp
dcmp_e1_DUT := jg_dcmp
dcmp_e1_PARAMS := Engines=1
dcmp_e1_PLUS := $(dcmp_e4_PLUS)

cmp_e2_FILES := -F $(abspath dv/cmp/tb_cmp.f)
cmp_e2_TOP := tb_cmp
cmp_e2_DUT := jg_cmp
cmp_e2_PARAMS := Engines=2
cmp_e2_PLUS := +corpus=$(CASES)/corpus_granules.hex
cmp_e1_FILES := $(cmp_e2_FILES)
cmp_e1_TOP := tb_cmp
cmp_e1_DUT := jg_cmp
cmp_e1_PARAMS := Engines=1
cmp_e1_PLUS := $(cmp_e2_PLUS)

$(foreach u,stt sba sec mem,$(eval $(u)_FILES := -F $(abspath dv/$(u)/tb_$(u).f)))
$(foreach u,stt sba sec mem,$(eval $(u)_TOP := tb))
$(foreach u,stt sba sec mem,$(eval $(u)_DUT := jg_$(u)))
# the DRAM master with one channel at full size
mem_one_FILES := $(mem_FILES) +define+JG_CFG_ONE_CHANNEL
mem_one_TOP := tb
mem_one_DUT := jg_mem
# the proved properties, also run as concurrent assertions in simulation
sba_props_FILES := -F $(abspath dv/sba/tb_sba.f) $(abspath formal/sba_props.sv) $(abspath formal/sba_bind.sv)
sba_props_TOP := tb
sba_props_DUT := jg_sba
sec_props_FILES := -F $(abspath dv/sec/tb_sec.f) +incdir+$(abspath formal) $(abspath formal/sec_props.sv) $(abspath formal/sec_bind.sv)
sec_props_TOP := tb
sec_props_DUT := jg_sec
trk_props_FILES := -F $(abspath formal/tb_host_trk.f)
trk_props_TOP := tb
trk_props_DUT := jg_host_trk

gbuf_FILES := -F $(abspath dv/gbuf/tb_gbuf.f)
gbuf_TOP := tb
gbuf_DUT := jg_gbuf
tag_FILES := -F $(abspath dv/tag/tb_jg_tag.f)
tag_TOP := tb
tag_DUT := jg_tag
gen_FILES := -F $(abspath dv/gen/tb_jg_gen.f)
gen_TOP := tb
gen_DUT := jg_gen

.PHONY: all lint elab test sim model formal mutants coverage synth pnr gatesim clean

all: lint elab test

# the shipped build, and the one-channel build through a harness that sets its configuration
ONE_CHANNEL_TOP := lint/jg_top_one_channel.sv

lint:
	$(call VERILATOR_LINT,jg_top) -F $(RTL_F) $(MACRO_MODELS)
	$(call SLANG_LINT,jg_top) -F $(RTL_F) $(MACRO_MODELS)
	$(call VERILATOR_LINT,jg_top_one_channel) -F $(RTL_F) $(MACRO_MODELS) $(ONE_CHANNEL_TOP)
	$(call SLANG_LINT,jg_top_one_channel) -F $(RTL_F) $(MACRO_MODELS) $(ONE_CHANNEL_TOP)

elab:
	$(call ELAB_LINT,jg_top) $(foreach m,$(MACRO_MODELS),$(SYN_OURS) $(m)) -F $(RTL_F)
	$(call ELAB_LINT,jg_top_one_channel) $(foreach m,$(MACRO_MODELS),$(SYN_OURS) $(m)) -F $(RTL_F) $(ONE_CHANNEL_TOP)

$(foreach s,$(SUITES),$(eval $(call dpi_rule,$(s),dv/common/jg_lz4_dpi.c $($(s)_DPI))))

# one test: make sim SUITE=top_full TEST=smoke SEED=1
sim: $(BUILD)/$(SUITE)/dpi.so
	$(call sim_cmd,$(BUILD)/$(SUITE),$($(SUITE)_FILES),$($(SUITE)_TOP),$($(SUITE)_DUT),$(SEED),+test=$(TEST) $($(SUITE)_PLUS) $(PLUSARGS),$($(SUITE)_PARAMS))

test:
	python3 dv/run_tests.py --list dv/tests.list --jobs $(JOBS) --build $(BUILD)/tests

formal:
	FORMAL_JOBS=$(JOBS) sh formal/run.sh $(BUILD)/formal

mutants:
	python3 dv/mutants/run.py --build $(BUILD)/mutants --jobs $(JOBS) --timeout 2400

SYN_SRCS = $(addprefix rtl/,$(shell sed -e 's/\#.*//' $(RTL_F) | grep -v '^-' | grep .))
SYN_TOP ?= jg_top
# wrappers that set the layout configuration, for the whole block and for the units it shrinks
LAYOUT_SRCS = $(wildcard rtl/top/jg_*_layout.sv)
PNR_UNITS ?= jg_ctl jg_sec jg_host_trk jg_mem jg_gbuf jg_gen jg_tag_layout jg_stt_layout jg_sba_layout jg_dcmp_layout jg_cmp_layout

# full-size build, or the layout build with SYN_TOP=jg_top_layout
synth:
	@mkdir -p $(BUILD)/synth
	$(call syn_run,$(SYN_TOP),$(BUILD)/synth/$(SYN_TOP),$(SYN_SRCS) $(LAYOUT_SRCS))

# layout unit by unit, sign-off checks, equivalence of the routed netlist
pnr: $(addprefix pnr-,$(PNR_UNITS))

pnr-%:
	@mkdir -p $(BUILD)/pnr/$*
	$(call syn_run,$*,$(BUILD)/pnr/$*/syn,$(SYN_SRCS) $(LAYOUT_SRCS))
	$(call pnr_flow,$*) finish
	$(call pnr_flow,$*) RUN_SCRIPT=$(abspath syn/layout/signoff.tcl) RUN_LOG_NAME_STEM=signoff run
	$(call eq_run,$*,$(BUILD)/pnr/$*/eq,$(call pnr_netlist,$*),$(BUILD)/pnr/$*/syn/stages,$(SYN_SRCS) $(LAYOUT_SRCS))

# the netlist of the full-size synthesis (make synth) from unknown values, with one top-level test
# that also fails on an unknown control output after reset
GATE_NETLIST ?= $(BUILD)/synth/jg_top/jg_top.v
GATE_TEST ?= smoke
$(eval $(call dpi_rule,gatesim,dv/common/jg_lz4_dpi.c $(top_full_DPI)))

gatesim: $(BUILD)/gatesim/dpi.so
	@test -f $(GATE_NETLIST) || { echo "FAIL gatesim: no netlist $(GATE_NETLIST), run make synth first"; false; }
	$(call gate_sim_cmd,$(BUILD)/gatesim,$(abspath rtl/common/jg_pkg.sv) -F $(abspath dv/models/models.f) \
	  +define+JG_GATE -F $(abspath dv/tb/tb.f) $(abspath $(GATE_NETLIST)),jg_tb,$(SEED),+test=$(GATE_TEST) $(top_full_PLUS))

# the host tracker's property suite uses a local variable across a variable delay, which Verilator
# does not compile; its unit is measured by the suite host_trk
COV_FIRST := top_full top_small dcmp_e4 gbuf dcmp_e1 cmp_e2 stt
# The one-channel build of full size differs from the shipped build only in the DRAM master's
# one-channel branches and the control unit's channel count, which the suites mem_one and ctl
# measure, and its own top-level build would cost about ten minutes of processor time in CI.
# The layout build runs in the simulator only, for the figures of the configuration that the
# layouts of the tag store, the table cache and the sub-block array stand for.
COV_SUITES ?= $(COV_FIRST) $(filter-out trk_props top_one top_layout $(COV_FIRST),$(SUITES))
# suites whose runs outweigh their compile, built with the design code optimised
COV_OPTIMISE ?= top_full top_small dcmp_e4 dcmp_e1 tag gen
# the two top-level builds compile side by side, so each takes half the jobs
COV_BUILD_JOBS ?= $(shell echo $$(( ($(JOBS) + 1) / 2 )))

coverage:
	python3 dv/coverage.py --list dv/tests.list --build $(BUILD)/coverage --jobs $(JOBS) --build-jobs $(COV_BUILD_JOBS) \
	  --exclude dv/coverage_exclude.txt --points dv/coverage_points.sv --optimise-suites '$(COV_OPTIMISE)' \
	  $(foreach s,$(COV_SUITES),--suite '$(s)|$($(s)_TOP)|$($(s)_PARAMS)|$($(s)_PLUS)|$($(s)_DPI)|$($(s)_FILES)')

model:
	MODEL_OUT=$(BUILD)/model sh model/run.sh

clean:
	rm -rf $(BUILD)
