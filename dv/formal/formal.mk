FORMAL_PROOFS ?= delay stream commit
FORMAL_BUILD = $(abspath $(BUILD))/formal

.PHONY: formal

# every task of every proof must end in PASS; a time-out or an error fails the target
formal:
	@mkdir -p $(FORMAL_BUILD); failed=0; \
	for proof in $(FORMAL_PROOFS); do \
	  start=$$(date +%s); \
	  (cd dv/formal && sby -f -j 2 --prefix $(FORMAL_BUILD)/$$proof $$proof.sby) \
	    > $(FORMAL_BUILD)/$$proof.log 2>&1 || failed=1; \
	  grep -h "DONE" $(FORMAL_BUILD)/$$proof.log | sed "s/^.*\/\([^/]*\)\] DONE (\([A-Z]*\).*/\1: \2/"; \
	  grep -q "DONE" $(FORMAL_BUILD)/$$proof.log || { echo "$$proof: no result"; failed=1; }; \
	  grep "DONE" $(FORMAL_BUILD)/$$proof.log | grep -v -q "DONE (PASS" && failed=1; \
	  echo "$$proof: $$(( $$(date +%s) - start )) s"; \
	done; \
	if [ $$failed -ne 0 ]; then echo "FORMAL FAILED"; exit 1; fi; echo "FORMAL PASSED"
