# Quilty-DPC build and checks

SHELL := /bin/bash
.DEFAULT_GOAL := test

BUILD ?= build
PYTHON ?= $(if $(wildcard build/venv/bin/python),build/venv/bin/python,python3)
VERILATOR ?= verilator
# Verilator build jobs (0: one per core)
VJOBS ?= 0
# Line, branch and cover-point counting in every simulation build
VCOVER ?= --coverage-line --coverage-user
CFLAGS_MODEL ?= -O2 -std=c11 -Wall -Wextra
export TMPDIR := /tmp

# Compiler cache of the Verilator builds. Every generated C++ file is compiled on its own,
# so a mutant copy or the macro build recompiles only the files that differ.
CCACHE ?= $(shell command -v ccache 2>/dev/null)
export CCACHE_DIR ?= $(abspath $(BUILD))/ccache
# Take this tree as the base even when a parent make exported its own, so that a mutant copy
# outside the parent's tree still sees the same relative paths and hits the main tree's entries.
export CCACHE_BASEDIR := $(CURDIR)
export CCACHE_SLOPPINESS ?= pch_defines,time_macros,include_file_mtime,include_file_ctime
VCACHE = --output-groups 0 $(if $(CCACHE),-MAKEFLAGS OBJCACHE=$(CCACHE))

LOGS := $(BUILD)/logs
LIB_F := rtl/lib/qd_lib.f
TOP_F := rtl/qd_top.f
WAIVERS := scripts/lint_waivers.vlt
VFLAGS_LINT := --lint-only -Wall -Irtl/lib $(WAIVERS)

# Shipped builds: name, top module and file list
LINT_BUILDS := top dpwm sample comp regs telem offset seq transient fault matrix phase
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
offset_TOP := qd_offset
offset_F := rtl/offset/qd_offset.f
seq_TOP := qd_seq
seq_F := rtl/seq/qd_seq.f
transient_TOP := qd_transient
transient_F := rtl/transient/qd_transient.f
fault_TOP := qd_fault
fault_F := rtl/fault/qd_fault.f
matrix_TOP := qd_matrix
matrix_F := rtl/matrix/qd_matrix.f
phase_TOP := qd_phase
phase_F := rtl/phase/qd_phase.f

.PHONY: lint lint-verilator lint-slang lint-mutants elab test coverage builds ripple-check mutants synth pnr clean \
  $(addprefix build-,model plant comp sample dpwm top standin macro matrix offset fault) \
  $(addprefix run-,$(TESTS)) mutant-equiv

lint: lint-verilator lint-slang lint-mutants

# Every mutant row must still name the line that holds its fault
lint-mutants:
	@$(PYTHON) scripts/mutants.py check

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

# Tests: each has a build-NAME and a run-NAME rule, and run-NAME leaves
# $(LOGS)/NAME.log and fails when its log shows a failing case.
TESTS := model plant loopcheck loopsteady comp_s1 comp_s2 sample_s1 sample_s3 dpwm top_models top_regs \
  top_latency top_missed top_spike top_reset top_loop top_trn_step top_dead macro_regs \
  top_fault top_fault_spike top_fault_long top_seq top_hiccup \
  matrix_s1 matrix_s2 matrix_loop offset_s1 offset_s2 fault_sat top_ripple top_balance top_phase top_xient top_audit \
  top_vin top_release top_store macro_store \
  $(addprefix top_float_,light nominal full vin_low vin_high light_vin_low light_vin_high)
KNOWN := dv/known_issues.txt
TALLY = $(PYTHON) scripts/tally.py $(KNOWN)
# Optimization levels of every Verilator build. They come from these alone, as a -O in the C flags
# would override them. OPT_FAST also builds the plant, the models and the DPI code. At -O1 the
# large test processes of the top level compile about four times faster than at -O2. The files
# of the top level's clocked processes run about 8% faster at -O2, but take nearly three times
# the CPU to compile, so a CI run gains about nothing. The DPWM, compensator and sampling benches
# run 12 to 22% longer at -O1, which their builds about make up. The slow files hold code that
# runs once, among it the coverage table of about 12,700 points in one function, which took over
# 360 s of CPU at -O1 and 13 s at -O0.
VOPT ?= OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O2
VBIN = $(VERILATOR) --binary -j $(VJOBS) $(VCACHE) $(VCOVER) --timing --assert --x-assign unique --x-initial unique -Idv/model \
  -MAKEFLAGS "$(VOPT)"
RAND = +verilator+rand+reset+2 +verilator+coverage+file+$(LOGS)/cov_$@.dat
# Extra plusargs of a run, such as +CASE=name to run one case
PLUSARGS ?=

# Every build that the tests run, the longest first. The macro build changes the testbench's class
# header, which every generated file includes, so it finds little in the cache.
SIM_BUILDS := build-top build-macro build-standin build-model build-plant build-comp build-sample \
  build-dpwm build-matrix build-offset build-fault $(BUILD)/tb/loop_expect.txt

builds:
	$(MAKE) --no-print-directory -j4 $(SIM_BUILDS)

# The long top-level tests run in shards side by side. Shard i of n (run-top_NAME@i) takes
# every n-th case of the test from the i-th and leaves its own log.
top_loop_SHARDS := 5
top_fault_SHARDS := 4
top_fault_spike_SHARDS := 2
top_fault_long_SHARDS := 5
top_seq_SHARDS := 5
top_hiccup_SHARDS := 2
top_trn_step_SHARDS := 4
top_xient_SHARDS := 9
top_audit_SHARDS := 14
top_phase_SHARDS := 4
top_balance_SHARDS := 2
top_vin_SHARDS := 3
top_ripple_SHARDS := 5
SHARD_NUMBERS := 1 2 3 4 5 6 7 8 9 10 11 12 13 14 15 16
test_parts = $(if $($1_SHARDS),$(addprefix $1@,$(wordlist 1,$($1_SHARDS),$(SHARD_NUMBERS))),$1)
TEST_PARTS = $(foreach test,$(TESTS),$(call test_parts,$(test)))
SHARD_PARTS = $(filter-out $(TESTS),$(TEST_PARTS))

# Parts on builds other than the top level, which run while it compiles, the longest first
UNIT_PARTS := macro_regs macro_store sample_s1 sample_s3 dpwm offset_s1 offset_s2 matrix_s1 matrix_s2 comp_s1 \
  comp_s2 fault_sat top_models model plant loopcheck loopsteady matrix_loop

# Start the longest runs on the top-level builds first, so that none of them starts late and holds
# up the end of make test. The others follow in the order of TESTS.
FIRST_PARTS := top_phase@3 top_phase@2 top_fault_long@1 top_loop@3 top_fault_long@5 \
  top_fault_long@2 top_loop@1 top_loop@2 top_loop@4 top_loop@5 top_fault_spike@1 top_fault_long@3 \
  top_fault_long@4 top_balance@1 top_balance@2 top_seq@1 top_ripple@1 top_ripple@2 top_ripple@3 top_ripple@4 \
  top_ripple@5 top_audit@14 top_audit@11 top_hiccup@1 top_reset top_spike top_xient@5 \
  top_xient@1 top_xient@2 top_xient@3 top_xient@4 top_xient@6 top_xient@7 top_xient@8 top_xient@9 \
  top_phase@1 top_float_nominal top_float_vin_low top_float_vin_high top_float_light top_float_full \
  top_float_light_vin_low top_float_light_vin_high
RUN_ORDER = $(UNIT_PARTS) $(filter $(TEST_PARTS),$(FIRST_PARTS)) \
  $(filter-out $(UNIT_PARTS) $(FIRST_PARTS),$(SHARD_PARTS) $(filter $(TESTS),$(TEST_PARTS)))

# One make runs every build and part, and the Verilator builds compile in its job slots. The three
# testbench builds start first, and each part waits on its own build only. When a build ends, make
# starts the parts that wait on it in the order of RUN_ORDER, but from where it stands in that
# list, so the parts of the top-level build come after every other part and start longest first.
test:
	@rm -rf $(LOGS) && mkdir -p $(LOGS)
	-@$(MAKE) --no-print-directory -k build-top build-macro build-standin $(addprefix run-,$(RUN_ORDER))
	@$(TALLY) $(addsuffix .log,$(addprefix $(LOGS)/,$(TEST_PARTS)))

# Lines, branches and cover points of the RTL over every run of the last make test
coverage:
	@rm -rf $(BUILD)/coverage && mkdir -p $(BUILD)/coverage
	-$(PYTHON) scripts/coverage.py $(LOGS) $(BUILD)/coverage > $(BUILD)/coverage/coverage.log 2>&1
	@cat $(BUILD)/coverage/coverage.log
	@$(TALLY) $(BUILD)/coverage/coverage.log

# C reference model self-test
build-model:
	@mkdir -p $(BUILD)/model
	gcc $(CFLAGS_MODEL) dv/model/model_test.c dv/model/model_sample.c dv/model/model_comp.c \
	  dv/model/model_duty.c -o $(BUILD)/model/model_test

run-model: build-model
	@mkdir -p $(LOGS)
	$(BUILD)/model/model_test > $(LOGS)/model.log 2>&1; $(TALLY) $(LOGS)/model.log

# Plant self-test and the floating-point loop on the plant
CFLAGS_PLANT ?= -O2 -std=c99 -Wall -Wextra

build-plant:
	@mkdir -p $(BUILD)/plant
	gcc $(CFLAGS_PLANT) -o $(BUILD)/plant/plant_selftest dv/plant/plant_selftest.c dv/plant/qd_plant.c -lm
	gcc $(CFLAGS_PLANT) -Idv/plant -Idv/scripts/gen -o $(BUILD)/plant/plant_loopcheck \
	  dv/plant/plant_loopcheck.c dv/plant/qd_plant.c -lm

run-plant: build-plant
	@mkdir -p $(LOGS)
	$(BUILD)/plant/plant_selftest > $(LOGS)/plant.log 2>&1; $(TALLY) $(LOGS)/plant.log

run-loopcheck: build-plant
	@mkdir -p $(LOGS)
	duty=$$($(PYTHON) dv/scripts/comp_response.py --load 10 --dead-rise 1 --dead-fall 1 --no-balance \
	  --print-duty) && $(BUILD)/plant/plant_loopcheck $$duty > $(LOGS)/loopcheck.log 2>&1; \
	  $(TALLY) $(LOGS)/loopcheck.log

run-loopsteady: build-plant
	@mkdir -p $(LOGS)
	duty=$$($(PYTHON) dv/scripts/comp_response.py --load 45 --dead-rise 6 --dead-fall 4 --no-balance \
	  --print-duty) && $(BUILD)/plant/plant_loopcheck --steady 45 6 4 $$duty > $(LOGS)/loopsteady.log 2>&1; \
	  $(TALLY) $(LOGS)/loopsteady.log

# Compensator unit bench
build-comp:
	@mkdir -p $(BUILD)
	$(VBIN) --top-module qd_comp_tb -Mdir $(BUILD)/comp_tb -o qd_comp_tb -f rtl/comp/qd_comp.f \
	  dv/unit/comp/qd_comp_tb.sv dv/model/model_comp.c > $(BUILD)/comp_tb.build.log 2>&1 || \
	  { tail -30 $(BUILD)/comp_tb.build.log; exit 1; }

run-comp_s%: build-comp
	@mkdir -p $(LOGS)
	$(BUILD)/comp_tb/qd_comp_tb +seed=$* +verilator+seed+$* $(RAND) $(PLUSARGS) > $(LOGS)/comp_s$*.log 2>&1; \
	  $(TALLY) $(LOGS)/comp_s$*.log

# Sampling unit bench
build-sample:
	@mkdir -p $(BUILD)
	$(VBIN) --top-module qd_sample_tb -Mdir $(BUILD)/sample_tb -o qd_sample_tb \
	  -f rtl/sample/qd_sample.f dv/unit/sample/qd_sample_tb.sv dv/model/model_sample.c \
	  > $(BUILD)/sample_tb.build.log 2>&1 || { tail -30 $(BUILD)/sample_tb.build.log; exit 1; }

run-sample_s%: build-sample
	@mkdir -p $(LOGS)
	$(BUILD)/sample_tb/qd_sample_tb +seed=$* +verilator+seed+$* $(RAND) $(PLUSARGS) > $(LOGS)/sample_s$*.log 2>&1; \
	  $(TALLY) $(LOGS)/sample_s$*.log

# Balancing matrix unit bench
build-matrix:
	@mkdir -p $(BUILD)
	$(VBIN) --top-module qd_matrix_tb -Mdir $(BUILD)/matrix_tb -o qd_matrix_tb \
	  -f rtl/matrix/qd_matrix.f dv/unit/common/tb_store_model.sv dv/unit/matrix/qd_matrix_tb.sv dv/model/model_matrix.c \
	  > $(BUILD)/matrix_tb.build.log 2>&1 || { tail -30 $(BUILD)/matrix_tb.build.log; exit 1; }

run-matrix_s%: build-matrix
	@mkdir -p $(LOGS)
	$(BUILD)/matrix_tb/qd_matrix_tb +seed=$* +verilator+seed+$* $(RAND) $(PLUSARGS) > $(LOGS)/matrix_s$*.log 2>&1; \
	  $(TALLY) $(LOGS)/matrix_s$*.log

# Balancing loop with the committed banks on the averaged array
run-matrix_loop:
	@mkdir -p $(LOGS)
	$(PYTHON) dv/unit/matrix/matrix_loop.py > $(LOGS)/matrix_loop.log 2>&1; $(TALLY) $(LOGS)/matrix_loop.log

# Offset optimizer unit bench
build-offset:
	@mkdir -p $(BUILD)
	$(VBIN) --top-module qd_offset_tb -Mdir $(BUILD)/offset_tb -o qd_offset_tb \
	  -f rtl/offset/qd_offset.f dv/unit/common/tb_store_model.sv dv/unit/offset/qd_offset_tb.sv dv/model/model_offset.c \
	  > $(BUILD)/offset_tb.build.log 2>&1 || { tail -30 $(BUILD)/offset_tb.build.log; exit 1; }

run-offset_s%: build-offset
	@mkdir -p $(LOGS)
	$(BUILD)/offset_tb/qd_offset_tb +seed=$* +verilator+seed+$* $(RAND) $(PLUSARGS) > $(LOGS)/offset_s$*.log 2>&1; \
	  $(TALLY) $(LOGS)/offset_s$*.log

# Saturation check unit bench
build-fault:
	@mkdir -p $(BUILD)
	$(VBIN) --top-module qd_fault_sat_tb -Mdir $(BUILD)/fault_tb -o qd_fault_sat_tb \
	  -f rtl/fault/qd_fault.f dv/unit/fault/qd_fault_sat_tb.sv dv/model/model_fault_sat.c \
	  > $(BUILD)/fault_tb.build.log 2>&1 || { tail -30 $(BUILD)/fault_tb.build.log; exit 1; }

run-fault_sat: build-fault
	@mkdir -p $(LOGS)
	$(BUILD)/fault_tb/qd_fault_sat_tb +seed=1 +verilator+seed+1 $(RAND) $(PLUSARGS) > $(LOGS)/fault_sat.log 2>&1; \
	  $(TALLY) $(LOGS)/fault_sat.log

# DPWM unit bench
# The coverage counters keep Verilator from splitting the always block of qd_dpwm_queue, which it
# then reports as circular logic (UNOPTFLAT). Lint without counters and Yosys find no loop.
build-dpwm:
	@mkdir -p $(BUILD)/dpwm_tb
	$(VERILATOR) --binary --timing --assert --timescale 1ps/1ps -j $(VJOBS) $(VCACHE) $(VCOVER) -Wno-WIDTH -Wno-ZERODLY \
	  -Wno-UNOPTFLAT -MAKEFLAGS "$(VOPT)" \
	  --top-module tb_dpwm -Mdir $(BUILD)/dpwm_tb/obj -o tb_dpwm -f rtl/lib/qd_lib.f \
	  -f rtl/dpwm/qd_dpwm.f -f dv/unit/dpwm/tb_dpwm.f dv/model/model_dpwm.c \
	  -CFLAGS "-I$(CURDIR)/dv/model" > $(BUILD)/dpwm_tb/build.log 2>&1 || \
	  { tail -30 $(BUILD)/dpwm_tb/build.log; exit 1; }

run-dpwm: build-dpwm
	@mkdir -p $(LOGS)
	$(BUILD)/dpwm_tb/obj/tb_dpwm $(RAND) $(PLUSARGS) > $(LOGS)/dpwm.log 2>&1; $(TALLY) $(LOGS)/dpwm.log

# Top-level testbench: the block with its observers, and the converter
# models alone against the plant
VTOP = $(VERILATOR) --binary $(VCOVER) --timing --assert -O2 --timescale 1ps/1ps --x-assign unique \
  --x-initial unique -Wno-fatal -Idv/tb -Idv/model -CFLAGS -I$(CURDIR)/dv/plant -CFLAGS -I$(CURDIR)/sw \
  -MAKEFLAGS "$(VOPT)" -j $(VJOBS) $(VCACHE) --top-module tb_top

build-top:
	@mkdir -p $(BUILD)/tb
	$(VTOP) -DQD_TB_HOOKS -CFLAGS -I$(CURDIR)/dv/model --Mdir $(BUILD)/tb/top -o tb_top \
	  -f dv/tb/tb_top.f > $(BUILD)/tb/top.build.log 2>&1 || { tail -30 $(BUILD)/tb/top.build.log; exit 1; }

# The same block with the bank stores on the ASAP7 macro models. Its class header differs from
# the top-level build, so it shares no object with it and compiles cold. Only the register test
# runs on it, so its fast files are compiled at -O0 too, which takes about a third of the CPU of
# -O1 per file and about four times the CPU in the run.
build-macro: VOPT = OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O2
build-macro:
	@mkdir -p $(BUILD)/tb
	$(VTOP) -DQD_TB_HOOKS -DQD_ASAP7 -CFLAGS -I$(CURDIR)/dv/model --Mdir $(BUILD)/tb/macro -o tb_top \
	  -f dv/tb/tb_top.f > $(BUILD)/tb/macro.build.log 2>&1 || { tail -30 $(BUILD)/tb/macro.build.log; exit 1; }

run-macro_regs: build-macro
	@mkdir -p $(LOGS)
	$(BUILD)/tb/macro/tb_top +TEST=regs $(TOP_ARGS) > $(LOGS)/macro_regs.log 2>&1; $(TALLY) $(LOGS)/macro_regs.log

# Reset in a store write, with the pins of the macros compared up to the next edge
run-macro_store: build-macro
	@mkdir -p $(LOGS)
	$(BUILD)/tb/macro/tb_top +TEST=store $(TOP_ARGS) > $(LOGS)/macro_store.log 2>&1; $(TALLY) $(LOGS)/macro_store.log

build-standin:
	@mkdir -p $(BUILD)/tb
	$(VTOP) -DTB_STANDIN --Mdir $(BUILD)/tb/standin -o tb_standin -f dv/tb/tb_standin.f \
	  > $(BUILD)/tb/standin.build.log 2>&1 || { tail -30 $(BUILD)/tb/standin.build.log; exit 1; }

$(BUILD)/tb/loop_expect.txt: dv/tb/tb_loop_expect.py dv/scripts/gen/comp_coeffs.json
	@mkdir -p $(BUILD)/tb
	$(PYTHON) dv/tb/tb_loop_expect.py $@

TOP_ARGS = $(RAND) $(PLUSARGS) +verilator+seed+1 +verilator+error+limit+10000 \
  +LOOP_EXPECT=$(BUILD)/tb/loop_expect.txt

run-top_models: build-standin
	@mkdir -p $(LOGS)
	$(BUILD)/tb/standin/tb_standin +TEST=models $(TOP_ARGS) > $(LOGS)/top_models.log 2>&1; \
	  $(TALLY) $(LOGS)/top_models.log

# Settled closed loop at an operating point, replayed through the floating-point compensator
run-top_float_%: build-top $(BUILD)/tb/loop_expect.txt
	@mkdir -p $(LOGS)
	$(BUILD)/tb/top/tb_top +TEST=float +POINT=$* +FLOAT_RECORD=$(LOGS)/top_float_$*.rec $(TOP_ARGS) \
	  > $(LOGS)/top_float_$*.sv.log 2>&1; \
	  $(PYTHON) dv/scripts/comp_response.py --compare $(LOGS)/top_float_$*.rec \
	  --sv-log $(LOGS)/top_float_$*.sv.log > $(LOGS)/top_float_$*.log 2>&1; \
	  $(TALLY) $(LOGS)/top_float_$*.log

# Shed cases of the offset optimizer, then the brute-force sweep at each measured duty. Every
# shard holds at least one shed case, so each leaves ripple figures of its own.
RIPPLE_PARTS = $(filter top_ripple@%,$(SHARD_PARTS))

run-top_ripple: build-top $(BUILD)/tb/loop_expect.txt
	rm -f $(BUILD)/tb/ripple_results.txt
	$(BUILD)/tb/top/tb_top +TEST=ripple $(TOP_ARGS) +RIPPLE_OUT=$(BUILD)/tb/ripple_results.txt \
	  > $(LOGS)/top_ripple.log 2>&1; $(PYTHON) dv/tb/tb_ripple_check.py $(BUILD)/tb/ripple_results.txt \
	  $(LOGS)/top_ripple.log >> $(LOGS)/top_ripple.log 2>&1; $(TALLY) $(LOGS)/top_ripple.log

$(addprefix run-,$(RIPPLE_PARTS)): run-top_ripple@%: build-top $(BUILD)/tb/loop_expect.txt
	@mkdir -p $(LOGS)
	rm -f $(BUILD)/tb/ripple_results@$*.txt
	$(BUILD)/tb/top/tb_top +TEST=ripple +SHARD=$*/$(top_ripple_SHARDS) $(TOP_ARGS) \
	  +RIPPLE_OUT=$(BUILD)/tb/ripple_results@$*.txt > $(LOGS)/top_ripple@$*.log 2>&1; \
	  $(PYTHON) dv/tb/tb_ripple_check.py $(BUILD)/tb/ripple_results@$*.txt $(LOGS)/top_ripple@$*.log \
	  >> $(LOGS)/top_ripple@$*.log 2>&1; $(TALLY) $(LOGS)/top_ripple@$*.log

# Every top-level run reads the loop expectations through TOP_ARGS
run-top_%: build-top $(BUILD)/tb/loop_expect.txt
	@mkdir -p $(LOGS)
	$(BUILD)/tb/top/tb_top +TEST=$* $(TOP_ARGS) > $(LOGS)/top_$*.log 2>&1; $(TALLY) $(LOGS)/top_$*.log

$(addprefix run-,$(filter-out $(RIPPLE_PARTS),$(SHARD_PARTS))): run-top_%: build-top \
  $(BUILD)/tb/loop_expect.txt
	@mkdir -p $(LOGS)
	$(BUILD)/tb/top/tb_top +TEST=$(firstword $(subst @, ,$*)) \
	  +SHARD=$(lastword $(subst @, ,$*))/$(top_$(firstword $(subst @, ,$*))_SHARDS) $(TOP_ARGS) \
	  > $(LOGS)/top_$*.log 2>&1; $(TALLY) $(LOGS)/top_$*.log

# Build steps named after each run, for the mutant runs
build-comp_s%: build-comp
	@:
build-sample_s%: build-sample
	@:
build-matrix_s%: build-matrix
	@:
build-offset_s%: build-offset
	@:
build-fault_sat: build-fault
	@:
build-top_models: build-standin
	@:
build-top_%: build-top
	@:

# Mutants: each row of the table is applied to a copy of the tree and run
# against its test, which must fail. A row whose test is equiv runs make mutant-equiv instead.
MUTANT_UNITS ?= dpwm regs comp sample telem matrix offset fault seq phase transient
MUTANT_JOBS ?= 4
MUTANT_TIMEOUT ?= 900
# Comma-separated row ids to run alone
MUTANT_ONLY ?=

# The log stays outside $(LOGS), which make test clears, so both can run at once. The last line
# gives the counts of the run. Python is kept from setting LC_CTYPE when the locale is C, as in CI,
# because ccache hashes the locale and every copy would then miss the main tree's objects.
mutants:
	@mkdir -p $(BUILD)/mutants
	PYTHONCOERCECLOCALE=0 $(PYTHON) scripts/mutants.py run --build $(abspath $(BUILD))/mutants --jobs $(MUTANT_JOBS) \
	  --timeout $(MUTANT_TIMEOUT) $(if $(MUTANT_ONLY),--only $(MUTANT_ONLY)) $(MUTANT_UNITS) 2>&1 | tee $(BUILD)/mutants/mutants.log; \
	  $(TALLY) $(BUILD)/mutants/mutants.log; status=$$?; \
	  grep '^mutant counts:' $(BUILD)/mutants/mutants.log || { echo "mutant counts: missing"; status=1; }; \
	  exit $$status

ripple-check:
	$(PYTHON) dv/scripts/ripple_check.py

# Formal proofs, unit:task of each .sby file in dv/formal, then the same properties as
# concurrent assertions in a Verilator run of each wrapper on three seeds
PROOFS := seq:state seq:stop fault:kill fault:events fault:bound fault:retry fault:latch \
  phase:mask phase:dwell
FORMAL_SIMS := seq fault phase

.PHONY: formal
formal:
	@rm -rf $(BUILD)/formal && mkdir -p $(BUILD)/formal
	@passed=0; failed=0; \
	for proof in $(PROOFS); do \
	  unit=$${proof%%:*}; task=$${proof##*:}; name=$${unit}_$${task}; \
	  echo "formal: proving $$name"; \
	  start=$$(date +%s); \
	  TERM=xterm timeout 240 sby -f -d $(BUILD)/formal/$$name dv/formal/qd_$$unit.sby $$task \
	    > $(BUILD)/formal/$$name.log 2>&1; \
	  seconds=$$(( $$(date +%s) - start )); \
	  status=$$(cat $(BUILD)/formal/$$name/status 2>/dev/null | cut -d' ' -f1); \
	  if [ "$$status" = PASS ]; then \
	    passed=$$((passed + 1)); \
	    echo "PASS formal_$$name ($${seconds} s)" | tee -a $(BUILD)/formal/formal.log; \
	  else \
	    failed=$$((failed + 1)); \
	    echo "FAIL formal_$$name ($${status:-ERROR}, $${seconds} s, see $(BUILD)/formal/$$name.log)" \
	      | tee -a $(BUILD)/formal/formal.log; \
	    grep -h "failed assertion" $(BUILD)/formal/$$name.log | sed 's/^/  /'; \
	  fi; \
	done; \
	for unit in $(FORMAL_SIMS); do \
	  name=formal_sim_$$unit; \
	  echo "formal: simulating the $$unit wrapper in Verilator"; \
	  if ! $(VERILATOR) --binary -j 2 --assert -Wno-fatal -Wno-lint -Wno-style -DTB_$${unit^^} \
	      -Irtl/lib -CFLAGS -O1 --Mdir $(BUILD)/formal/sim_$$unit --top-module tb_formal \
	      rtl/pkg/qd_pkg.sv rtl/fault/qd_fault_pkg.sv \
	      $$(grep -v 'incdir\|_pkg.sv' rtl/$$unit/qd_$$unit.f) dv/formal/qd_$${unit}_formal.sv \
	      dv/formal/tb_formal.sv > $(BUILD)/formal/$$name.log 2>&1; then \
	    failed=$$((failed + 1)); \
	    echo "FAIL $$name (build, see $(BUILD)/formal/$$name.log)" | tee -a $(BUILD)/formal/formal.log; \
	    continue; \
	  fi; \
	  for seed in 1 2 3; do \
	    $(BUILD)/formal/sim_$$unit/Vtb_formal +verilator+seed+$$seed \
	      +verilator+error+limit+1000000 >> $(BUILD)/formal/$$name.log 2>&1; \
	  done; \
	  grep "clocks done" $(BUILD)/formal/$$name.log; \
	  broken=$$(grep -o 'assertion [A-Za-z0-9_]* failed' $(BUILD)/formal/$$name.log | sort -u | cut -d' ' -f2); \
	  if [ "$$(grep -c 'clocks done' $(BUILD)/formal/$$name.log)" != 3 ]; then \
	    failed=$$((failed + 1)); \
	    echo "FAIL $$name (run ended early, see $(BUILD)/formal/$$name.log)" | tee -a $(BUILD)/formal/formal.log; \
	  elif [ -n "$$broken" ]; then \
	    for assertion in $$broken; do \
	      failed=$$((failed + 1)); \
	      echo "FAIL $${name}_$$assertion" | tee -a $(BUILD)/formal/formal.log; \
	    done; \
	  else \
	    passed=$$((passed + 1)); \
	    echo "PASS $$name" | tee -a $(BUILD)/formal/formal.log; \
	  fi; \
	done; \
	echo "$$passed passed, $$failed failed" | tee -a $(BUILD)/formal/formal.log
	@$(TALLY) $(BUILD)/formal/formal.log

# Proof that a mutant row leaves every output of its module unchanged from reset on
ROW ?=
EQUIV_TIMEOUT ?= 900

mutant-equiv:
	@test -n "$(ROW)" || { echo "FAIL mutant-equiv: give the table row as ROW=N"; exit 1; }
	$(PYTHON) scripts/mutant_equiv.py $(ROW) --build $(BUILD)/equiv --timeout $(EQUIV_TIMEOUT)

clean:
	rm -rf $(BUILD)

# Synthesis and timing of the full design in the OpenROAD flow
FLOW_CORES ?= $(shell nproc)
FLOW_MAKE = $(MAKE) -C $(FLOW_HOME) DESIGN_CONFIG=$(abspath syn/config.mk) \
  WORK_HOME=$(abspath $(BUILD)/flow) NUM_CORES=$(FLOW_CORES)
SYNTH_RESULTS := $(BUILD)/flow/results/asap7/qd_top/base
SYNTH_REPORTS := $(BUILD)/flow/reports/asap7/qd_top/base
ASAP7_LIB := $(FLOW_HOME)/platforms/asap7/lib/NLDM

synth:
	@echo "synth: yosys through the OpenROAD flow, units kept as modules"
	$(FLOW_MAKE) synth
	@for corner in SS FF; do \
	  echo "synth: OpenSTA at corner $$corner"; \
	  QD_CORNER=$$corner QD_SDC=syn/constraint.sdc QD_NETLIST=$(SYNTH_RESULTS)/1_2_yosys.v \
	    sta -exit syn/sta.tcl > $(BUILD)/flow/sta_$$corner.log 2>&1 \
	    || { tail -20 $(BUILD)/flow/sta_$$corner.log; echo "FAIL synth timing at $$corner"; exit 1; }; \
	done
	@$(PYTHON) syn/report.py --stat $(SYNTH_REPORTS)/synth_stat.txt \
	  --seq-lib $(ASAP7_LIB)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
	  --macro-lib $(ASAP7_LIB)/fakeram7_2048x39.lib --macro-lib $(ASAP7_LIB)/fakeram7_256x32.lib \
	  --sta-ss $(BUILD)/flow/sta_SS.log --sta-ff $(BUILD)/flow/sta_FF.log \
	  | tee $(BUILD)/flow/synth_summary.txt; exit $${PIPESTATUS[0]}

# Layout unit by unit from the one configuration and SDC
PNR_UNITS := regs offset comp transient matrix_row telem dpwm_core sample matrix_window \
  dpwm_channel phase_duty phase fault seq matrix_ctrl matrix_bank
PNR_UNIT ?= $(PNR_UNITS)
PNR_CELL_LIMIT := 40000
# Layout units run side by side, each on its share of the cores, the largest first.
# Detailed routing of a unit of 20,000 to 25,000 cells takes 5 to 10 GB, so two run at once.
PNR_JOBS ?= 2
PNR_CORES ?= $(shell n=$$(( $$(nproc) / $(PNR_JOBS) )); echo $$(( n > 0 ? n : 1 )))

pnr:
	@mkdir -p $(BUILD)/pnr
	@rm -f $(foreach unit,$(PNR_UNIT),$(BUILD)/pnr/qd_$(unit).result)
	@echo "pnr: $(words $(PNR_UNIT)) layout units, $(PNR_JOBS) at a time on $(PNR_CORES) cores each"
	-@$(MAKE) --no-print-directory -k -j$(PNR_JOBS) $(addprefix pnr-,$(PNR_UNIT))
	@echo "pnr: results"; \
	failed=0; \
	for unit in $(PNR_UNIT); do \
	  result=$(BUILD)/pnr/qd_$$unit.result; \
	  if [ -s $$result ]; then tail -1 $$result; else echo "FAIL pnr qd_$$unit (no result)"; fi; \
	  grep -q '^PASS' $$result 2>/dev/null || failed=$$((failed + 1)); \
	done; \
	echo "pnr: $$(( $(words $(PNR_UNIT)) - failed )) passed, $$failed failed"; \
	$(if $(filter-out $(PNR_UNIT),$(PNR_UNITS)),echo "pnr: not laid out in this run: $(filter-out $(PNR_UNIT),$(PNR_UNITS))";) \
	test $$failed -eq 0

pnr-%:
	@design=qd_$*; \
	flow="$(MAKE) -C $(FLOW_HOME) DESIGN_CONFIG=$(abspath syn/config.mk) DESIGN_NAME=$$design \
	  DESIGN_NICKNAME=$$design WORK_HOME=$(abspath $(BUILD)/pnr) NUM_CORES=$(PNR_CORES)"; \
	results=$(BUILD)/pnr/results/asap7/$$design/base; \
	log=$(BUILD)/pnr/$$design.log; \
	result=$(BUILD)/pnr/$$design.result; \
	fail() { tail -20 $$2; echo "FAIL pnr $$design ($$1)" | tee $$result; exit 1; }; \
	rm -rf $(BUILD)/pnr/results/asap7/$$design $(BUILD)/pnr/logs/asap7/$$design \
	  $(BUILD)/pnr/reports/asap7/$$design $(BUILD)/pnr/objects/asap7/$$design; \
	echo "pnr: $$design synthesis"; \
	MAKEFLAGS= $$flow synth > $$log 2>&1 || fail synthesis $$log; \
	cells=$$(awk '$$NF == "cells" { n = $$1 } END { print n }' \
	  $(BUILD)/pnr/reports/asap7/$$design/base/synth_stat.txt); \
	echo "pnr: $$design has $$cells cells"; \
	if [ -z "$$cells" ] || [ "$$cells" -gt $(PNR_CELL_LIMIT) ]; then \
	  echo "FAIL pnr $$design (cell count '$$cells', limit $(PNR_CELL_LIMIT))" | tee $$result; exit 1; \
	fi; \
	echo "pnr: $$design floorplan to final"; \
	MAKEFLAGS= $$flow finish >> $$log 2>&1 || fail flow $$log; \
	for corner in SS FF; do \
	  echo "pnr: $$design OpenSTA at corner $$corner"; \
	  sta_log=$(BUILD)/pnr/$${design}_sta_$$corner.log; \
	  QD_CORNER=$$corner QD_DESIGN=$$design QD_SDC=syn/constraint.sdc \
	    QD_NETLIST=$$results/6_final.v QD_SPEF=$$results/6_final.spef \
	    sta -exit syn/sta.tcl > $$sta_log 2>&1 || fail "timing at $$corner" $$sta_log; \
	done; \
	$(PYTHON) syn/layout_check.py --design $$design \
	  --logs $(BUILD)/pnr/logs/asap7/$$design/base \
	  --sta-ss $(BUILD)/pnr/$${design}_sta_SS.log --sta-ff $(BUILD)/pnr/$${design}_sta_FF.log \
	  | tee $$result; \
	exit $${PIPESTATUS[0]}
