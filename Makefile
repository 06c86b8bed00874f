# Khabarovsk-NIC build targets
SHELL := /bin/bash
JOBS ?= $(shell nproc)
PYTEST := python3 -m pytest -q -p no:cacheprovider

.PHONY: all lint test elab coverage model formal mutants clean

all: lint test elab

lint:
	scripts/lint.sh

# KH_COVERAGE=1 builds every test with coverage counters for make coverage
export KH_COVERAGE

test:
	rm -f build/results/figures.txt
ifeq ($(KH_COVERAGE),1)
	scripts/coverage.py start
endif
	$(PYTEST) -n $(JOBS) dv/tests
ifeq ($(KH_COVERAGE),1)
	scripts/coverage.py seal
endif
	@echo "== measured figures"
	@sort build/results/figures.txt

elab:
	scripts/elab.sh

# Reports the counts of the last make test with KH_COVERAGE=1, or runs it first
coverage:
ifneq ($(KH_COVERAGE),1)
	$(MAKE) --no-print-directory test KH_COVERAGE=1
endif
	scripts/coverage.py report

model:
	dv/murphi/run.sh

formal:
	scripts/formal.sh

mutants:
	python3 scripts/mutants.py run

clean:
	rm -rf build

# SYNTHESIS AND LAYOUT
# OpenROAD flow on ASAP7, run in build/syn/<build>
SYN_BUILD ?= large
PNR_BUILD ?= layout
# Units under about 60,000 cells at the layout set go whole, the other six
# as their largest submodules. kh_tx_src goes whole and also as kh_tx_rotate,
# because its whole layout needs more memory than 24 GB.
PNR_UNITS ?= axi_m err net host_if cq fmt_rx fmt_tx \
	mbx_wr mbx_ptr rel_wheel rel_issue rx_vc1 rx_wr tx_db pkt_engine pkt_cmd \
	mbx_dedup tx_src tx_rotate tx_plan tx_sched rel_store mbx_pend
PNR_CORES ?= 4
SYN_FLOW = TMPDIR=/tmp $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
	DESIGN_CONFIG=$(CURDIR)/syn/config.mk

.PHONY: synth pnr flops flow_home netlist_test netlist_reset

flow_home:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set: point it at the OpenROAD flow"; exit 1; }

synth: flow_home
	$(SYN_FLOW) WORK_HOME=$(CURDIR)/build/syn/$(SYN_BUILD) KH_BUILD=$(SYN_BUILD) clean_synth
	$(SYN_FLOW) WORK_HOME=$(CURDIR)/build/syn/$(SYN_BUILD) KH_BUILD=$(SYN_BUILD) synth
	KH_REPORT_DIR=$(CURDIR)/build/syn/$(SYN_BUILD) $(SYN_FLOW) \
		WORK_HOME=$(CURDIR)/build/syn/$(SYN_BUILD) KH_BUILD=$(SYN_BUILD) \
		run RUN_SCRIPT=$(CURDIR)/syn/scripts/synth_timing.tcl RUN_LOG_NAME_STEM=synth_timing
	cat build/syn/$(SYN_BUILD)/synth_timing.txt
	syn/scripts/constant_flops.sh $(SYN_BUILD)
	KH_REPORT_DIR=$(CURDIR)/build/syn/$(SYN_BUILD) $(SYN_FLOW) \
		WORK_HOME=$(CURDIR)/build/syn/$(SYN_BUILD) KH_BUILD=$(SYN_BUILD) \
		run RUN_SCRIPT=$(CURDIR)/syn/scripts/check_netlist.tcl RUN_LOG_NAME_STEM=check_netlist

# Per-VI flops of the large build by unit (Yosys only, no flow needed)
flops:
	syn/scripts/vi_flops.sh

# Every unit (or submodule, named without its kh_ prefix) is laid out alone at
# the layout sizes, and each run is checked before the next one starts.
pnr: flow_home
	failed=""; \
	for unit in $(PNR_UNITS); do \
		$(SYN_FLOW) WORK_HOME=$(CURDIR)/build/syn/pnr/$$unit KH_BUILD=$(PNR_BUILD) \
			KH_UNIT=$$unit NUM_CORES=$(PNR_CORES) finish && \
		syn/scripts/check_pnr.py build/syn/pnr/$$unit || failed="$$failed $$unit"; \
	done; \
	test -z "$$failed" || { echo "pnr failed:$$failed"; exit 1; }

# NETLIST SIMULATION
# Both read the kh_nic netlist of make synth SYN_BUILD=layout.
netlist_test: flow_home
	$(PYTEST) dv/netlist/test_netlist.py

netlist_reset: flow_home
	dv/netlist/reset_x.py
