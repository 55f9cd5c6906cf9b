SHELL := /bin/bash
.SHELLFLAGS := -euo pipefail -c
MAKEFLAGS += --output-sync=target

# shipped builds as NUM_PORTS NUM_PRIOS NUM_CELLS
BUILDS := default min max
PARAMS_default := 4 8 16384
PARAMS_min := 1 4 4096
PARAMS_max := 8 8 65536

JOBS ?= $(shell nproc)
FLOW_HOME ?= /opt/orfs/flow
export FLOW_HOME
export BV_FLIST ?= rtl/bv.f
export BV_TOP ?= bv_top

LINT := $(foreach b,$(BUILDS),lint-verilator-$(b) lint-slang-$(b))
ELAB := $(addprefix elab-,$(BUILDS))

# bv_sched has the same three builds, named sched-<build> in build/
SCHED_ENV := BV_FLIST=rtl/sched.f BV_TOP=bv_sched_top
SCHED_LINT := $(foreach b,$(BUILDS),lint-verilator-sched-$(b) lint-slang-sched-$(b))
SCHED_ELAB := $(addprefix elab-sched-,$(BUILDS))

.PHONY: lint elab test coverage formal mutants power synth synth-sched synth-commit gls gls-sched pnr pnr-sched pnr-sched-min pnr-sched-arb clean \
	$(LINT) $(ELAB) $(SCHED_LINT) $(SCHED_ELAB)

lint: $(LINT) $(SCHED_LINT)

$(LINT): lint-%:
	scripts/lint.sh $(subst -, ,$*) $(PARAMS_$(lastword $(subst -, ,$*)))

$(SCHED_LINT): lint-%:
	$(SCHED_ENV) scripts/lint.sh $(word 1,$(subst -, ,$*)) sched-$(word 3,$(subst -, ,$*)) $(PARAMS_$(word 3,$(subst -, ,$*)))

elab: $(ELAB) $(SCHED_ELAB)

$(ELAB): elab-%:
	scripts/elab.sh $* $(PARAMS_$*)

$(SCHED_ELAB): elab-sched-%:
	$(SCHED_ENV) scripts/elab.sh sched-$* $(PARAMS_$*)

# every test run leaves its coverage under build/coverage, so an older run is cleared first
test:
	rm -rf build/coverage
	python3 -m pytest -n $(JOBS) dv

coverage:
	scripts/coverage.py

.PHONY: formal

formal:
	$(MAKE) --no-print-directory -f formal/formal.mk -j$(JOBS) formal

mutants:
	scripts/mutants.py run --jobs $(JOBS) $(if $(UNITS),--units $(UNITS))

power:
	python3 dv/power/run.py --build default --compare-force

synth:
	syn/run_synth.sh synth default $(PARAMS_default)

synth-sched:
	$(SCHED_ENV) syn/run_synth.sh synth sched-default $(PARAMS_default)

# bv_commit alone, with the port budget of a unit
synth-commit:
	syn/run_synth.sh synth default $(PARAMS_default) commit

# the all-minimum netlist of a block from the flow, then Icarus from X and with traffic
gls:
	dv/gls/run.py

gls-sched:
	dv/gls/run.py --top bv_sched_top

# the all-minimum build is past 40,000 cells, so each unit is laid out alone
PNR_UNITS := adm acct lanes csr pfc ecn stat pwr

pnr: $(addprefix pnr-,$(PNR_UNITS))

pnr-%:
	syn/run_synth.sh pnr min $(PARAMS_min) $*

# bv_sched's all-minimum build is laid out whole, and its arbiter alone at eight
# queues, the size that the all-minimum build does not reach
pnr-sched: pnr-sched-min pnr-sched-arb

pnr-sched-min:
	$(SCHED_ENV) syn/run_synth.sh pnr sched-min $(PARAMS_min)

pnr-sched-arb:
	BV_TOP_PARAMS="NUM_PRIOS 8" syn/run_synth.sh pnr sched $(PARAMS_default) sched_arb

clean:
	rm -rf build/lint build/elab build/syn build/mutants build/coverage
