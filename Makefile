# Amudarya-L1Calo build and check targets, run from the repository root

include tools/tools.mk

BUILD ?= large
UNIT ?=
PARAMS ?=
BENCH ?=

# The runs of tests_long take longer than the runner's default time limit of 900 s
LONG_TIMEOUT := 5400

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

.PHONY: all lint test test-full test-random test-verilator coverage elab synth synth-unit reconfig-long accuracy mutants formal pnr clean

all: lint test elab

# Verilator -Wall and slang on the three builds and the wrapper shapes. The
# Verilator reads of the bench tops are left to test-full.
lint:
	scripts/lint.sh -j $(JOBS) "$(WRAPPER_SHAPES)"

# The CI list: the lines of each bench marked ci or ci=<build>. The planted
# faults of units whose own tests pass follow, each on the test that kills
# it. Every other line and build, and the waived faults, which are known to
# survive, are left to test-full.
test:
	$(TEST_RUNNER) -j $(JOBS) $(BENCH)
ifeq ($(BENCH),)
	dv/mutants/run.sh -j $(JOBS) --joined --no-waived
endif

# every line of every bench in every build it names, the long runs of
# tests_long among them, the lint checks that make lint leaves out, every
# bench in Verilator, and every planted fault of the joined units
test-full:
	scripts/lint.sh -j $(JOBS) --extra "$(WRAPPER_SHAPES)" $(BENCH)
	$(TEST_RUNNER) -j $(JOBS) --full --long-file tests_long --long-timeout $(LONG_TIMEOUT) $(BENCH)
	scripts/run_verilator.py -j $(JOBS) $(BENCH)
ifeq ($(BENCH),)
	dv/mutants/run.sh -j $(JOBS) --joined
endif

# every random-start line
test-random:
	$(TEST_RUNNER) -j $(JOBS) --full --random-start only $(BENCH)

# every bench built and run in Verilator, both builds, the top-level bench
# in parts
test-verilator:
	scripts/run_verilator.py -j $(JOBS) $(BENCH)

# Line and branch coverage of rtl/ in Verilator, over the tests of dv/coverage/runs
COVERAGE_MIN := 90

coverage:
	@rm -rf build/coverage
	@status=0; start=$$(date +%s); \
	scripts/run_verilator.py -j $(JOBS) --coverage build/coverage --runs dv/coverage/runs || status=1; \
	verilator_coverage --write build/coverage/merged.dat build/coverage/data/*.dat || status=1; \
	verilator_coverage --annotate build/coverage/annotated build/coverage/merged.dat \
	  > build/coverage/annotate.log 2>&1 || status=1; \
	scripts/coverage_report.py build/coverage/merged.dat build/coverage/report.txt \
	  --exclusions dv/coverage/exclusions --builds build/coverage --min $(COVERAGE_MIN) rtl/amu_large.f rtl/amu_small.f || status=1; \
	python3 dv/scripts/cover_points.py build/coverage/merged.dat dv/coverage/cover_points.txt || status=1; \
	echo "coverage: $$(( $$(date +%s) - start )) s wall time, CPU time user and system (this shell, then all it ran):"; \
	times; \
	exit $$status

# 500 commits at random times under traffic with link faults, both builds
reconfig-long:
	$(TEST_RUNNER) -j $(JOBS) --full --timeout $(LONG_TIMEOUT) --tests-file tests_long top

# jet ET, ET, HT, missing ET and missing HT against a double-precision model, both builds
ACCURACY_DUMPS := $(foreach build,large small,$(foreach test,accuracy sum_accuracy,build/test/top/$(build)/$(test).dump))

accuracy:
	$(TEST_RUNNER) -j $(JOBS) --only accuracy,sum_accuracy top
	@status=0; for dump in $(ACCURACY_DUMPS); do python3 dv/scripts/accuracy.py $$dump || status=1; done; exit $$status

# every planted fault of dv/mutants/mutants.tsv
mutants:
	dv/mutants/run.sh -j $(JOBS)

# Bounded and inductive proofs, one sby task a job, run in parallel on JOBS
FORMAL_JOBS := amu_srt:list3_2 amu_srt:list3_3 amu_srt:list3_4 amu_srt:free2_2 amu_srt:free2_3
FORMAL_JOBS += amu_srt:free2_4 amu_srt:gaps2 amu_srt:list2 amu_ofm:queue amu_cfg_commit:wrap amu_cfg_commit:zero
FORMAL_JOBS += amu_dbg_spy:ctl amu_dbg_spy:ctl_large amu_dbg_spy:reach
FORMAL_JOBS += amu_dbg_access:cross amu_dbg_access:cross_payload amu_dbg_access:cross_outcome
FORMAL_JOBS += amu_dbg_access:cross_held amu_dbg_access:cross_settle amu_dbg_access:cross_agree
FORMAL_JOBS += amu_dbg_access:cross_cover amu_dbg_access:cross_cover_late
FORMAL_JOBS += amu_dbg_access:arb amu_dbg_access:arb_bound
FORMAL_JOBS += amu_dbg_access:sync_model amu_dbg_access:sync_model_cover
FORMAL_JOBS += amu_crc32:data32 amu_crc32:data64
FORMAL_JOBS += amu_ecc:codec64 amu_ecc:codec64_double_low amu_ecc:codec64_double_high
FORMAL_JOBS += amu_ecc:scrub amu_ecc:scrub_data

# Expanded late, so that a FORMAL_JOBS line further down is still taken
FORMAL_RUNS = $(addprefix formal-job.,$(subst :,.,$(FORMAL_JOBS)))

formal:
	@mkdir -p build/formal
	@rm -f $(patsubst formal-job.%,build/formal/%.result,$(FORMAL_RUNS))
	@start=$$(date +%s); \
	$(MAKE) --no-print-directory -k -j $(JOBS) $(FORMAL_RUNS); \
	echo "formal: $$(( $$(date +%s) - start )) s wall time"; \
	status=0; \
	for run in $(patsubst formal-job.%,%,$(FORMAL_RUNS)); do \
	  if [ -f build/formal/$$run.result ]; then cat build/formal/$$run.result; \
	  else echo "$$run: no result"; status=1; fi; \
	  grep -q ' PASS ' build/formal/$$run.result 2>/dev/null || status=1; \
	done; \
	cat $(patsubst formal-job.%,build/formal/%.result,$(FORMAL_RUNS)) 2>/dev/null | \
	  awk '{ for (i = 2; i <= NF; i++) if ($$i ~ /^CPU-s/) total += $$(i - 1) } \
	       END { printf "formal: %d CPU-s\n", total }'; \
	exit $$status

# A job passes only when sby exits 0 and reports PASS.
formal-job.%:
	@mkdir -p build/formal; run=$*; sby_file=$${run%%.*}; task=$${run#*.}; \
	start=$$(date +%s); \
	/usr/bin/time -f '%U %S' -o build/formal/$$run.cpu sh -c \
	  "cd dv/formal && TMPDIR=/tmp sby -f -d ../../build/formal/$$run $$sby_file.sby $$task" \
	  > build/formal/$$run.log 2>&1; \
	code=$$?; seconds=$$(( $$(date +%s) - start )); \
	cpu=$$(awk 'NF == 2 { printf "%d", $$1 + $$2 + 0.5 }' build/formal/$$run.cpu 2>/dev/null); \
	if [ $$code -eq 0 ] && grep -q 'DONE (PASS, rc=0)' build/formal/$$run.log; then \
	  echo "$$run: PASS $$seconds s $${cpu:-?} CPU-s" > build/formal/$$run.result; \
	else \
	  verdict=$$(sed -n 's/.*DONE (\([A-Z]*\), rc=.*/\1/p' build/formal/$$run.log | tail -n 1); \
	  echo "$$run: FAILED ($${verdict:-no verdict}) $$seconds s $${cpu:-?} CPU-s, see build/formal/$$run.log" \
	    > build/formal/$$run.result; \
	  cat build/formal/$$run.result; exit 1; \
	fi

elab:
	$(ELAB_RUNNER) "$(WRAPPER_SHAPES)"

# The whole of amu_top under syn/amu_top.sdc
synth:
	$(SYNTH_TOP_RUNNER) $(BUILD)

synth-unit:
	@test -n "$(UNIT)" || { echo "usage: make synth-unit UNIT=<module> [BUILD=large|small|layout] [PARAMS='NAME=VALUE ...']"; exit 2; }
	$(SYNTH_RUNNER) $(UNIT) $(BUILD) "$(PARAMS)"

# The netlist of amu_top in the simulator from X: the smoke test and the
# X-start check, small build unless GLS_BUILD is set. Synthesizes first when
# the netlist is missing or older than its sources. Not run in CI.
GLS_BUILD ?= small

.PHONY: gls
gls:
	$(GLS_RUNNER) $(GLS_BUILD)

# Layout runs of syn/pnr/runs, PNR_JOBS at a time on PNR_CORES threads each.
# RUN=<name> runs one. The table of figures follows, and any failed run
# fails the target.
PNR_JOBS ?= 2
PNR_CORES ?= 2
RUN ?=
PNR_ALL_RUNS = $(shell sed -e 's/\#.*//' syn/pnr/runs | awk 'NF { print $$1 }')
PNR_RUNS = $(if $(RUN),$(RUN),$(PNR_ALL_RUNS))

pnr:
	@mkdir -p build/pnr
	@status=0; \
	$(MAKE) --no-print-directory -k -j $(PNR_JOBS) $(addprefix pnr-run.,$(PNR_RUNS)) || status=1; \
	scripts/pnr_report.py --table $(addprefix build/pnr/,$(PNR_RUNS)) || status=1; \
	exit $$status

pnr-run.%:
	@PNR_CORES=$(PNR_CORES) $(PNR_RUNNER) $* > build/pnr/$*.log 2>&1; status=$$?; \
	tail -n 20 build/pnr/$*.log; exit $$status

clean:
	rm -rf build
