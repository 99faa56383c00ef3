FORMAL_DIR := $(abspath $(BUILD))/formal

# PROOFS
# Every dv/formal/<block>/<name>.sby is one proof, run by make formal-<name>
# from the repository root, so the paths in its files section start there.
# A proof passes only if each of its default tasks ends in PASS. A failure, an
# undecided induction, a time-out or a missing tool fails the target.
FORMAL_SBY    := $(sort $(filter-out dv/formal/mutants/%,$(wildcard dv/formal/*/*.sby)))
FORMAL_PROOFS := $(notdir $(basename $(FORMAL_SBY)))
FORMAL_LIMIT  ?= 3600

.PHONY: formal $(addprefix formal-,$(FORMAL_PROOFS))
formal: $(addprefix formal-,$(FORMAL_PROOFS))
	@test -n "$(FORMAL_PROOFS)" || { echo "formal: no proof found in dv/formal"; exit 1; }

$(addprefix formal-,$(FORMAL_PROOFS)): formal-%:
	bash dv/formal/run_sby.sh $(filter %/$*.sby,$(FORMAL_SBY)) $(FORMAL_DIR)/$* $(FORMAL_LIMIT)

# HARNESS IN SIMULATION
# The input-queue harness also runs in Verilator under a random driver that
# keeps its assumptions, which are checked there as assertions.
INQ_SIM_SRC := rtl/pkg/mxl_pkg.sv rtl/slice/mxl_slice_pkg.sv rtl/slice/mxl_slice_inq.sv \
               dv/formal/inq/mxl_slice_inq_formal.sv dv/formal/inq/tb_slice_inq_formal.sv
INQ_SIM_BIN := $(FORMAL_DIR)/sim_slice_inq/Vtb_slice_inq_formal

.PHONY: formal-sim-slice_inq
formal: formal-sim-slice_inq

$(INQ_SIM_BIN): $(INQ_SIM_SRC)
	mkdir -p $(@D)
	$(VERILATOR) --binary --assert -Wno-fatal $(VJOBS) --Mdir $(@D) \
	  --top-module tb_slice_inq_formal $(INQ_SIM_SRC) -o $(@F)

formal-sim-slice_inq: $(INQ_SIM_BIN)
	$(call run_limited,$(INQ_SIM_BIN))

# MUTANT PROOFS
# Each proof reads the product RTL beside a copy that carries the row's
# fault, written by the mutant script into the build folder, and checks the
# two in the miter dv/formal/mutants/<module>_equiv.sv.
define mutant_proof
.PHONY: mutant-proof-$(1)
mutant-proof-$(1):
	python3 scripts/mutants.py copy --ids $(1) --out $(FORMAL_DIR)/$(1)/$(2)_mutant.sv
	sed 's|@MUTANT@|$(FORMAL_DIR)/$(1)/$(2)_mutant.sv|' dv/formal/mutants/$(2)_equiv.sby | \
	  sby -f -d $(FORMAL_DIR)/$(1)/prove
endef

$(eval $(call mutant_proof,M09,mxl_rob))
$(eval $(call mutant_proof,M32,mxl_prefetch))
$(eval $(call mutant_proof,M37,mxl_slice_walk))
