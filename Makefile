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

.PHONY: all lint test elab synth-unit reconfig-long accuracy mutants clean

all: lint test elab

lint:
	scripts/lint.sh "$(WRAPPER_SHAPES)" $(BENCH)

# The planted faults of units whose own tests pass run with the full suite.
test:
	$(TEST_RUNNER) -j $(JOBS) $(BENCH)
ifeq ($(BENCH),)
	dv/mutants/run.sh --joined
endif

# 500 commits at random times under traffic with link faults, both builds
reconfig-long:
	$(TEST_RUNNER) -j $(JOBS) --tests-file tests_long top

# calibrated jet ET against a double-precision model, both builds
accuracy:
	$(TEST_RUNNER) -j $(JOBS) --only accuracy top
	python3 dv/scripts/accuracy.py build/test/top/large/accuracy.dump
	python3 dv/scripts/accuracy.py build/test/top/small/accuracy.dump

# every planted fault of dv/mutants/mutants.tsv
mutants:
	dv/mutants/run.sh

elab:
	$(ELAB_RUNNER) "$(WRAPPER_SHAPES)"

synth-unit:
	@test -n "$(UNIT)" || { echo "usage: make synth-unit UNIT=<module> [BUILD=large|small] [PARAMS='NAME=VALUE ...']"; exit 2; }
	$(SYNTH_RUNNER) $(UNIT) $(BUILD) "$(PARAMS)"

clean:
	rm -rf build
