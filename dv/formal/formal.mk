# MUTANT PROOFS
# Each proof reads the product RTL beside a copy that carries the row's
# fault, written by the mutant script into the build folder.
FORMAL_DIR := $(abspath $(BUILD))/formal

.PHONY: mutant-proof-M37
mutant-proof-M37:
	python3 scripts/mutants.py copy --ids M37 --out $(FORMAL_DIR)/M37/mxl_slice_walk_mutant.sv
	sed 's|@MUTANT@|$(FORMAL_DIR)/M37/mxl_slice_walk_mutant.sv|' dv/formal/mxl_slice_walk_equiv.sby | \
	  sby -f -d $(FORMAL_DIR)/M37/prove
