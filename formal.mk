# =============================================================================
# formal.mk : SymbiYosys proofs at small sizes
# =============================================================================

FORMAL_DIR    ?= $(BUILD_DIR)/formal
FORMAL_JOBS   ?= $(JOBS)
FORMAL_PROOFS := fifo_d4 fifo_d5 error_log_d4 context record_dma eqt eqt_narrow feat label
FORMAL_COVERS := record_dma eqt eqt_narrow feat label
FORMAL_CI     := fifo_d4 fifo_d5 error_log_d4 context record_dma label eqt-induction

.PHONY: formal formal-cover formal-eqt-induction formal-eqt-bounded
.PHONY: $(addprefix formal-,$(FORMAL_PROOFS)) $(addprefix formal-cover-,$(FORMAL_COVERS))

# The proofs run side by side, because the longest takes most of the time.
# The table's bounded tasks (make formal-eqt-bounded) and the feature-store
# proof (make formal-feat) are left out, to keep CI within its processor
# time. For the same reason the labeling and table tasks of CI take the
# word-level model (tag wordlevel in their .sby files) and bitwuzla.
formal:
	@$(MAKE) --no-print-directory -j$(FORMAL_JOBS) $(addprefix formal-,$(FORMAL_CI))

formal-cover: $(addprefix formal-cover-,$(FORMAL_COVERS))

# Each proof runs in its own folder, so they can run side by side
$(addprefix formal-,$(FORMAL_PROOFS)): formal-%:
	@mkdir -p $(FORMAL_DIR)
	sby -f --prefix $(FORMAL_DIR)/$* formal/$*.sby

# Table alone: the recycling and link induction tasks, and the bounded tasks
formal-eqt-induction:
	@mkdir -p $(FORMAL_DIR)
	sby -f --prefix $(FORMAL_DIR)/eqt formal/eqt.sby free release link

formal-eqt-bounded:
	@mkdir -p $(FORMAL_DIR)
	sby -f --prefix $(FORMAL_DIR)/eqt formal/eqt.sby bmc table
	sby -f --prefix $(FORMAL_DIR)/eqt_narrow formal/eqt_narrow.sby bmc

# Reach of the bounded proofs: the step at which each cover is first met
$(addprefix formal-cover-,$(FORMAL_COVERS)): formal-cover-%:
	@mkdir -p $(FORMAL_DIR)
	sby -f --prefix $(FORMAL_DIR)/$* formal/$*.sby cover

# =============================================================================
# Labeling proof on frames of 4 x 2 pixels
# =============================================================================
.PHONY: formal-cover-label-frame formal-reach-label formal-deep

formal-cover-label-frame:
	@mkdir -p $(FORMAL_DIR)
	sby -f --prefix $(FORMAL_DIR)/label formal/label.sby frame_cover

# One fixed stimulus with one merge a frame
formal-reach-label:
	@mkdir -p $(FORMAL_DIR)
	sby -f --prefix $(FORMAL_DIR)/label formal/label.sby reach

# Two whole frames with merges, outside CI
formal-deep:
	@mkdir -p $(FORMAL_DIR)
	sby -f --prefix $(FORMAL_DIR)/label formal/label.sby deep

# Area sum of the feature store by induction, not yet decided
.PHONY: formal-feat-sum
formal-feat-sum:
	@mkdir -p $(FORMAL_DIR)
	sby -f --prefix $(FORMAL_DIR)/feat formal/feat.sby sum

# Record properties of the feature store to depths 19 and 40, outside CI
.PHONY: formal-feat-deep
formal-feat-deep:
	@mkdir -p $(FORMAL_DIR)
	sby -f --prefix $(FORMAL_DIR)/feat formal/feat.sby records deep

# The same by k-induction and by abc pdr, not yet decided
.PHONY: formal-feat-unbounded
formal-feat-unbounded:
	@mkdir -p $(FORMAL_DIR)
	sby -f --prefix $(FORMAL_DIR)/feat formal/feat.sby records_kind records_pdr

# Induction proofs of the table's root copies, forest, flatten and root
# lookups, outside CI
.PHONY: formal-slow
formal-slow:
	@mkdir -p $(FORMAL_DIR)
	sby -f --prefix $(FORMAL_DIR)/eqt formal/eqt.sby copy forest word flat root

# Proofs that the surviving mutants are equivalent to the design
.PHONY: formal-mutants
formal-mutants:
	@mkdir -p $(FORMAL_DIR)/mutants
	formal/mutant_proof.sh M004 $(FORMAL_DIR)/mutants
	formal/mutant_proof.sh M012 $(FORMAL_DIR)/mutants
	formal/mutant_proof.sh M033 $(FORMAL_DIR)/mutants
	formal/mutant_proof.sh M043 $(FORMAL_DIR)/mutants
