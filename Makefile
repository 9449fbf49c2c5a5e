# Bassano-RDMA build and check targets

include tools/tools.mk

SHELL := /bin/bash
.SHELLFLAGS := -eu -o pipefail -c

BUILDS := 200g 400g
BUILD_DIR := build
MODELS := dv/models/models.f

# Set TOP_FALLBACK to 0 once bsr_top is in the file lists, so that a missing
# top fails lint and elaboration.
TOP ?= bsr_top
TOP_FALLBACK ?= 0

T ?=
JOBS ?= $(shell nproc)
MODEL_TIME_LIMIT ?= 300

.PHONY: all ci ci-tests ci-side ci-checks ci-coverage regress regress-tests regress-coverage lint test elab \
  verilate coverage model synth synth-units equiv-unit netlist-sim reset-report pnr pnr-report setup clean \
  mutants formal

all: ci

# make ci runs two lanes. The test lane takes CI_TEST_JOBS jobs, and the other
# lane runs the checks and then the coverage run on the rest of the cores, so
# that a 2-core machine runs exactly two jobs at a time.
CI_JOBS ?= $(shell nproc)
CI_SIDE_JOBS ?= $(shell n=$(CI_JOBS); echo $$(( n / 2 > 0 ? n / 2 : 1 )))
CI_TEST_JOBS ?= $(shell n=$(CI_JOBS); s=$(CI_SIDE_JOBS); echo $$(( n - s > 0 ? n - s : 1 )))
CHECK_JOBS ?= $(CI_SIDE_JOBS)

ci:
	@echo "ci: tests on $(CI_TEST_JOBS) jobs, checks and coverage on $(CI_SIDE_JOBS)"
	@$(MAKE) --no-print-directory -j2 ci-tests ci-side

# Rows marked regress run in make regress only.
ci-tests:
	@python3 dv/run_tests.py --ci --jobs $(CI_TEST_JOBS)

# Run the coverage also after a failed check, so that one run shows both.
ci-side:
	@status=0; \
	$(MAKE) --no-print-directory ci-checks || status=1; \
	$(MAKE) --no-print-directory ci-coverage || status=1; \
	exit $$status

ci-checks:
	@$(MAKE) --no-print-directory lint
	@$(MAKE) --no-print-directory elab
	@$(MAKE) --no-print-directory formal
	@$(MAKE) --no-print-directory mutants JOBS=$(CHECK_JOBS)

# A release runs every row and the coverage of both builds, in the same lanes.
regress:
	@echo "regress: tests on $(CI_TEST_JOBS) jobs, coverage on $(CI_SIDE_JOBS)"
	@$(MAKE) --no-print-directory -j2 regress-tests regress-coverage

regress-tests:
	@python3 dv/run_tests.py --jobs $(CI_TEST_JOBS)

regress-coverage:
	@$(MAKE) --no-print-directory coverage JOBS=$(CI_SIDE_JOBS)

# CI measures the 200G unit rows that are not marked regress and the
# top-level rows of CI_COVERAGE_TOP, which share one build of tb_top_b2b.
# They reach bsr_top and the cover points that no unit bench hits (C1, C10
# at PMTUs of 256 to 4,096 bytes and C11). make coverage keeps the first
# top-level row of every group.
CI_COVERAGE_TOP ?= top_reset_200g top_psn_wrap_200g top_evict_200g
empty :=
space := $(empty) $(empty)
ci-coverage:
	@$(MAKE) --no-print-directory coverage JOBS=$(CI_SIDE_JOBS) COVERAGE_BUILDS=200g COVERAGE_SET=--ci \
	  COVERAGE_TESTS='^(?!top_)|^($(subst $(space),|,$(strip $(CI_COVERAGE_TOP))))$$$$'

lint:
	@for build in $(BUILDS); do \
	  rtl/lint/lint.sh rtl/bsr_$$build.f $(TOP) $(TOP_FALLBACK); \
	done

test:
	@python3 dv/run_tests.py --jobs $(JOBS) $(if $(T),--filter '$(T)')

# Line and branch coverage and the cover points, run under Verilator, of
# every unit row and the first top-level row of each group. Each model is
# built with one make job, so the run takes exactly JOBS cores. The top-level
# benches are built with COVERAGE_SPLIT tests each, one build at a time and
# within COVERAGE_MEMORY bytes of address space.
COVERAGE_TESTS ?= .
COVERAGE_BUILDS ?= $(BUILDS)
COVERAGE_SET ?=
COVERAGE_SPLIT ?= 8
COVERAGE_MEMORY ?= 12000000000
coverage:
	@rm -rf $(BUILD_DIR)/coverage
	@mkdir -p $(BUILD_DIR)/coverage
	@for build in $(COVERAGE_BUILDS); do \
	  python3 dv/coverage/points.py --build $$build --out $(BUILD_DIR)/coverage/points_$$build.dat; \
	done
	@COVERAGE=1 VERILATE_JOBS=1 python3 dv/run_tests.py --runner verilate --jobs $(JOBS) \
	  --build-dir $(BUILD_DIR)/coverage/tests --filter '$(COVERAGE_TESTS)' $(COVERAGE_SET) \
	  --one-per-group --split $(COVERAGE_SPLIT) --split-memory $(COVERAGE_MEMORY) \
	  --xfail dv/coverage/xfail.tsv --drop-models \
	  $(foreach build,$(COVERAGE_BUILDS),--build $(build))
	@python3 dv/coverage/report.py --runs $(BUILD_DIR)/coverage/tests \
	  --points '$(BUILD_DIR)/coverage/points_BUILD.dat' \
	  $(foreach build,$(COVERAGE_BUILDS),--build $(build))

verilate:
	@python3 dv/run_tests.py --runner verilate --jobs $(JOBS) --build-dir $(BUILD_DIR)/verilate \
	  $(if $(T),--filter '$(T)')

elab:
	@for build in $(BUILDS); do \
	  tops=$$(rtl/lint/tops.sh rtl/bsr_$$build.f $(TOP) $(TOP_FALLBACK)); \
	  for top in $$tops; do \
	    $(ELABORATE) rtl/bsr_$$build.f $$top $(MODELS); \
	  done; \
	done

formal:
	@formal/run.sh

mutants:
	@python3 dv/mutants/run.py --jobs $(JOBS)

model:
	@mkdir -p $(BUILD_DIR)/model
	@models=$$(ls model/*.m 2>/dev/null || true); \
	if [ -z "$$models" ]; then echo "model: no model/*.m found"; exit 1; fi; \
	for source in $$models; do \
	  name=$$(basename $$source .m); \
	  echo "model: $$name"; \
	  rumur --output $(BUILD_DIR)/model/$$name.c $$source; \
	  gcc -O2 -mcx16 -o $(BUILD_DIR)/model/$$name $(BUILD_DIR)/model/$$name.c -lpthread; \
	  status=0; \
	  timeout $(MODEL_TIME_LIMIT) $(BUILD_DIR)/model/$$name > $(BUILD_DIR)/model/$$name.log 2>&1 || status=$$?; \
	  tail -n 5 $(BUILD_DIR)/model/$$name.log; \
	  if [ $$status -eq 124 ]; then echo "model: FAIL $$name: time-out after $(MODEL_TIME_LIMIT) s"; exit 1; fi; \
	  if [ $$status -ne 0 ]; then echo "model: FAIL $$name: exit $$status"; exit 1; fi; \
	  echo "model: PASS $$name"; \
	done

synth:
	@failed=""; \
	for build in $(BUILDS); do \
	  tops=$$(rtl/lint/tops.sh rtl/bsr_$$build.f $(TOP) $(TOP_FALLBACK)); \
	  for top in $$tops; do \
	    SYNTH_REQUIRE_TIMING=1 $(SYNTHESIZE) rtl/bsr_$$build.f $$top $(BUILD_DIR)/synth/$$build/$$top || \
	      failed="$$failed $$build/$$top"; \
	  done; \
	done; \
	if [ -n "$$failed" ]; then echo "synth: FAIL in$$failed"; exit 1; fi; \
	echo "synth: PASS"

# Synthesize units as their own tops, for example UNITS="bsr_qpc bsr_mpt".
BUILD ?= 200g
UNITS ?= bsr_top
synth-units:
	@$(SYNTHESIZE_UNITS) rtl/bsr_$(BUILD).f $(BUILD_DIR)/synth_units/$(BUILD) $(UNITS)

# Prove the netlist of every unit of bsr_top equal to its RTL, one unit at a
# time, or only the units named, for example UNIT="bsr_mpt bsr_cq". Each unit
# gets the parameters of its instance in bsr_top.
UNIT ?=
EQUIV_CHECKS ?= 2
EQUIV_WALL ?= 1800
equiv-unit:
	@$(EQUIVALENCE_UNITS) rtl/bsr_$(BUILD).f rtl/$(TOP).v $(BUILD_DIR)/equiv_unit/$(BUILD) \
	  --checks $(EQUIV_CHECKS) --wall $(EQUIV_WALL) $(if $(UNIT),--units $(UNIT))

# Register bits that the reset drives, per unit instance, from an elaboration
# of each build by Yosys
reset-report:
	@python3 syn/reset_report.py $(foreach build,$(BUILDS),--build $(build)=rtl/bsr_$(build).f) \
	  --top $(TOP) --models $(MODELS) --build-dir $(BUILD_DIR)/reset_report

# Layout is outside CI. Each unit of syn/pnr_units.txt is synthesized as its
# own top and laid out alone, for example PNR_UNITS="bsr_cc bsr_sched".
# PNR_JOBS units run at once, each on PNR_CORES cores. The flow of each unit
# runs without this make's flags, so that its stages run in order.
PNR_UNITS ?= $(shell awk '!/^#/ && NF { print $$1 }' syn/pnr_units.txt)
PNR_CORES ?= 2
PNR_JOBS ?= $(shell jobs=$$(( $$(nproc) / $(PNR_CORES) )); [ $$jobs -ge 1 ] || jobs=1; echo $$jobs)
pnr:
	@status=0; \
	$(MAKE) --no-print-directory -k -j$(PNR_JOBS) $(addprefix pnr-unit-,$(PNR_UNITS)) || status=1; \
	python3 syn/pnr_report.py --cover rtl/$(TOP).v $(BUILD_DIR)/pnr/$(BUILD) $(PNR_UNITS) || status=1; \
	exit $$status

pnr-unit-%:
	@line=$$(awk -v unit=$* '$$1 == unit' syn/pnr_units.txt); \
	if [ -z "$$line" ]; then echo "pnr: $* is not in syn/pnr_units.txt"; exit 1; fi; \
	set -- $$line; \
	env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL NUM_CORES=$(PNR_CORES) $(PLACE_AND_ROUTE) rtl/bsr_$(BUILD).f $(BUILD) $$1 $$2 \
	  $(BUILD_DIR)/pnr/$(BUILD)/$$1 "$${@:3}"

# Print the layout figures of an earlier make pnr
pnr-report:
	@python3 syn/pnr_report.py $(BUILD_DIR)/pnr/$(BUILD) $(PNR_UNITS)

# Run the netlists of make synth in one top-level row and from an unknown
# start through reset. This is outside CI.
NETLIST_ROW ?= top_req_b2b_two_acks
NETLIST_RESET_CYCLES ?= 2000
netlist-sim:
	@failed=""; \
	for build in $(BUILDS); do \
	  $(NETLIST_SIMULATE) --build $$build --netlist $(BUILD_DIR)/synth/$$build/$(TOP)/$(TOP).v \
	    --row $(NETLIST_ROW)_$$build --reset-cycles $(NETLIST_RESET_CYCLES) \
	    --build-dir $(BUILD_DIR)/netlist_sim/$$build || failed="$$failed $$build"; \
	done; \
	if [ -n "$$failed" ]; then echo "netlist-sim: FAIL in$$failed"; exit 1; fi; \
	echo "netlist-sim: PASS"

setup:
	@missing=""; \
	for package in rumur tshark python3-pip; do \
	  dpkg -s $$package > /dev/null 2>&1 || missing="$$missing $$package"; \
	done; \
	if [ -n "$$missing" ]; then \
	  echo "setup: installing$$missing"; \
	  sudo=""; [ "$$(id -u)" = 0 ] || sudo=sudo; \
	  $$sudo apt-get update; \
	  DEBIAN_FRONTEND=noninteractive $$sudo apt-get install -y $$missing; \
	fi
	@python3 -c 'import scapy' 2> /dev/null || python3 -m pip install scapy
	@echo "setup: done"

clean:
	rm -rf $(BUILD_DIR)
