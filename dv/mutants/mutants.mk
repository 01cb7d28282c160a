.PHONY: mutants

mutants:
	sh dv/mutants/run.sh
