CI_MUTANTS += syn-mutants

.PHONY: syn-mutants

# the mutant stage of make ci takes the scenarios of the proxy's coverage stage, or those of syn-test
# while syn-test is a stage of its own, and then waits for it
SYN_MUTANT_STIMULUS = $(if $(SYN_COV_DIR),$(SYN_COV_DIR)/tests,$(abspath $(SYN_BUILD))/syn_tests)
ci-stages: export SYN_MUTANT_ARGS += --stimulus $(SYN_MUTANT_STIMULUS)
ci-stage-syn-mutants: | $(if $(filter syn-test,$(CI_TEST)),ci-stage-syn-test)

# one-line faults from the proxy's mutant table, each on a copy of the committed tree
syn-mutants:
	python3 dv/mutants/run.py --block syn $(SYN_MUTANT_ARGS)
