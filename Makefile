# Khabarovsk-NIC build targets
SHELL := /bin/bash
JOBS ?= $(shell nproc)
PYTEST := python3 -m pytest -q -p no:cacheprovider

.PHONY: all lint test elab model mutants clean

all: lint test elab

lint:
	scripts/lint.sh

test:
	rm -f build/results/figures.txt
	$(PYTEST) -n $(JOBS) dv/tests
	@echo "== measured figures"
	@sort build/results/figures.txt

elab:
	scripts/elab.sh

model:
	dv/murphi/run.sh

mutants:
	python3 scripts/mutants.py run

clean:
	rm -rf build
