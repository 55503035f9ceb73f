ifndef DV_RUNS
include dv/dv.mk
endif

COVERAGE_LABELS = $(foreach run,$(DV_RUNS),$(word 2,$(subst :, ,$(run))))

.PHONY: coverage

# logs of the last make test, one for every label of the regression
coverage:
	python3 scripts/coverage.py $(BUILD)/logs $(COVERAGE_LABELS)
