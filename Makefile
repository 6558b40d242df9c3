# Quilty-DPC build and checks

SHELL := /bin/bash
.DEFAULT_GOAL := test

BUILD ?= build
PYTHON ?= python3
VERILATOR ?= verilator
CFLAGS_MODEL ?= -O2 -std=c11 -Wall -Wextra
export TMPDIR := /tmp

LOGS := $(BUILD)/logs
LIB_F := rtl/lib/qd_lib.f
TOP_F := rtl/qd_top.f
WAIVERS := scripts/lint_waivers.vlt
VFLAGS_LINT := --lint-only -Wall -Irtl/lib $(WAIVERS)

# Shipped builds: name, top module and file list
LINT_BUILDS := top dpwm sample comp regs telem
top_TOP := qd_top
top_F := $(TOP_F)
dpwm_TOP := qd_dpwm
dpwm_F := rtl/dpwm/qd_dpwm.f
sample_TOP := qd_sample
sample_F := rtl/sample/qd_sample.f
comp_TOP := qd_comp
comp_F := rtl/comp/qd_comp.f
regs_TOP := qd_regs
regs_F := rtl/regs/qd_regs.f
telem_TOP := qd_telem
telem_F := rtl/telem/qd_telem.f

.PHONY: lint lint-verilator lint-slang elab test ripple-check mutants synth pnr clean

lint: lint-verilator lint-slang

lint-verilator: $(addprefix lint-v-,$(LINT_BUILDS))
lint-slang: $(addprefix lint-s-,$(LINT_BUILDS))

lint-v-%:
	@echo "lint: verilator -Wall $($*_TOP)"
	@$(VERILATOR) $(VFLAGS_LINT) -f $($*_F) --top-module $($*_TOP)

lint-s-%:
	@echo "lint: slang $($*_TOP)"
	@slang --quiet -Irtl/lib -f $($*_F) --top $($*_TOP)

elab:
	@mkdir -p $(BUILD)/elab
	@echo "elab: yosys read_slang of qd_top"
	yosys -q -l $(BUILD)/elab/elab.log -s syn/elab.ys
	@echo "elab: no latch, loop, undriven or multiply driven net"

ripple-check:
	$(PYTHON) dv/scripts/ripple_check.py

clean:
	rm -rf $(BUILD)
