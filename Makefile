# Amudarya-L1Calo build and check targets, run from the repository root

include tools/tools.mk

BUILD ?= large
UNIT ?=
PARAMS ?=
BENCH ?=

# Wrapper shapes (module:depth:width) that lint and elab build beside the
# list's own tops, so that every macro branch of the wrappers is read.
WRAPPER_SHAPES := \
	amu_ram_sp:128:320 \
	amu_ram_sp:64:512 \
	amu_ram_sp:512:256 \
	amu_ram_sp:256:20 \
	amu_ram_sp:4096:39 \
	amu_ram_sp:600:36 \
	amu_ram_1r1w:32:200 \
	amu_ram_1r1w:64:100 \
	amu_ram_1r1w:200:64

.PHONY: all lint test test-verilator elab synth synth-unit reconfig-long accuracy mutants formal clean

all: lint test elab

lint:
	scripts/lint.sh "$(WRAPPER_SHAPES)" $(BENCH)

# The planted faults of units whose own tests pass run with the full suite.
test:
	$(TEST_RUNNER) -j $(JOBS) $(BENCH)
ifeq ($(BENCH),)
	dv/mutants/run.sh --joined
endif

# every bench built and run in Verilator, both builds
test-verilator:
	scripts/run_verilator.py -j $(JOBS) $(BENCH)

# 500 commits at random times under traffic with link faults, both builds
reconfig-long:
	$(TEST_RUNNER) -j $(JOBS) --tests-file tests_long top

# jet ET, ET, HT, missing ET and missing HT against a double-precision model, both builds
ACCURACY_DUMPS := $(foreach build,large small,$(foreach test,accuracy sum_accuracy,build/test/top/$(build)/$(test).dump))

accuracy:
	$(TEST_RUNNER) -j $(JOBS) --only accuracy,sum_accuracy top
	@status=0; for dump in $(ACCURACY_DUMPS); do python3 dv/scripts/accuracy.py $$dump || status=1; done; exit $$status

# every planted fault of dv/mutants/mutants.tsv
mutants:
	dv/mutants/run.sh

# Bounded and inductive proofs of the sorter, the commit logic and the debug access path
FORMAL_JOBS := amu_srt:list2 amu_srt:list3 amu_srt:free2 amu_cfg_commit:wrap amu_cfg_commit:zero
FORMAL_JOBS += amu_dbg_access:cross amu_dbg_access:cross_cover amu_dbg_access:arb amu_dbg_access:arb_bound

formal:
	@mkdir -p build/formal
	@for job in $(FORMAL_JOBS); do \
	  sby_file=$${job%%:*}; task=$${job##*:}; \
	  (cd dv/formal && TMPDIR=/tmp sby -f -d ../../build/formal/$$sby_file.$$task $$sby_file.sby $$task) \
	    > build/formal/$$sby_file.$$task.log 2>&1 \
	    || { echo "formal: $$sby_file $$task did not pass, see build/formal/$$sby_file.$$task.log"; exit 1; }; \
	  echo "formal: $$sby_file $$task passed"; \
	done

elab:
	$(ELAB_RUNNER) "$(WRAPPER_SHAPES)"

# The whole of amu_top under syn/amu_top.sdc
synth:
	$(SYNTH_TOP_RUNNER) $(BUILD)

synth-unit:
	@test -n "$(UNIT)" || { echo "usage: make synth-unit UNIT=<module> [BUILD=large|small] [PARAMS='NAME=VALUE ...']"; exit 2; }
	$(SYNTH_RUNNER) $(UNIT) $(BUILD) "$(PARAMS)"

clean:
	rm -rf build
