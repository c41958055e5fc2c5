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
sim_cmd = cd $(1) && $(SIM) sim $(2) -sv_lib $(abspath $(1))/dpi --top $(3) --seed $(5) \
  --two-state=random:$(5) --two-state-module $(4) $(addprefix -G,$(7)) +seed=$(5) $(6)

VERILATOR_LINT = $(VERILATOR) --lint-only -Wall --top-module jg_top lint/verilator.vlt
SLANG_LINT = $(SLANG) --top jg_top -Wextra
ELAB_LINT = $(SYN) lint --top jg_top --rules chip --no-latches --gate jg_clk_gate \
  --clock clk_i --reset rst_ni
SYN_OURS = --ours
