# Volga-MAC build entry points: lint, test, elab (CI), synth and pnr (release).
# Tests register themselves in dv/tests/**/*.mk fragments (see dv/tests/README.rst).

SHELL := /bin/bash
TESTS :=
include $(sort $(wildcard dv/tests/*.mk dv/tests/*/*.mk))

.PHONY: all lint test elab print-var list-tests clean formal mutants
all: lint test elab

# The value is printed by make itself, not by a shell, so that any text in it is safe. The
# variables that dv/scripts/run_all.sh sets on the command line are not exported: expanded for
# every test, their text exceeds the size the kernel allows for one environment string.
unexport VG_RUN_ALL_DUMP VG_RUN_ALL_NAMES
print-var:
	@: $(info $($(VAR)))

list-tests:
	@for t in $(TESTS); do echo $$t; done

# test: every registered test on each of its seeds; closes with "N passed, N failed".
test:
	@bash dv/scripts/run_all.sh $(TESTS)

test-%:
	@bash dv/scripts/run_all.sh $*

lint:
	@bash lint/run_lint.sh

elab:
	@bash syn/run_elab.sh

# formal: every SymbiYosys proof in dv/formal, task by task; closes with "N passed, N failed".
formal:
	@bash dv/scripts/run_formal.sh

# mutants: the mutation campaign of dv/mutants/mutants.tsv (deliberate test bugs, each applied
# to a copy of the tree under build/mutants); closes with "N passed, N failed".
mutants:
	@bash dv/scripts/run_mutants.sh

clean:
	rm -rf build

# synth: flow synthesis and slow-corner timing of the gateway configuration (CFG=sensor for the
# other); pnr: the layout of the sensor-port configuration, unit by unit (BLOCKS: the units to
# lay out, default all; NUM_CORES: flow threads, default 3; PNR_GLS=0 leaves out the
# whole-design synthesis and its gate-level checks). See syn/README.rst.
.PHONY: synth pnr
synth:
	@bash syn/run_synth.sh $(or $(CFG),gateway)

pnr:
	@BLOCKS='$(BLOCKS)' NUM_CORES='$(or $(NUM_CORES),3)' PNR_GLS='$(or $(PNR_GLS),1)' \
	  bash syn/run_pnr.sh

# coverage: RTL line and branch coverage, cover points and corner-case cover properties of the
# runs of make test (COV_REUSE=1: the runs of the last make test; without, it runs make test's
# runs first); closes with "N passed, N failed" (doc/testplan.rst, "Coverage").
.PHONY: coverage
coverage:
	@COV_REUSE='$(COV_REUSE)' bash dv/scripts/run_coverage.sh
