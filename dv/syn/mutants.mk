CI_MUTANTS += syn-mutants

.PHONY: syn-mutants

# until the proxy has a coverage stage, the mutant stage of make ci takes the scenarios that syn-test
# generated, so it waits for that stage
ci-stages: export SYN_MUTANT_ARGS += --stimulus $(abspath $(SYN_BUILD))/syn_tests
ci-stage-syn-mutants: | ci-stage-syn-test

# one-line faults from the proxy's mutant table, each on a copy of the committed tree
syn-mutants:
	python3 dv/mutants/run.py --block syn $(SYN_MUTANT_ARGS)
