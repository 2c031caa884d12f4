# proofs, each an sby file in formal/ with its task after a colon
FORMAL_PROOFS ?= egress:control8 egress:control16 egress:track8 egress:track16 apb ingest \
  pvf_egress:order pvf_egress:progress pvf_egress:track pvf_assoc pvf_apb \
  jet_sorter:c4 jet_sorter:c8 jet_sorter:c32 jet_cluster:c4 jet_cluster:c8 \
  jet_egress:j2 jet_egress:j4 jet_egress:j8 \
  tau_lists:l4 tau_lists:l8 tau_lists:l16 tau_resolve:l4 tau_ingest tau_egress:l2 tau_egress:l4
# The APB bridge proof took 1,601 s beside the tests and other work, so the limit keeps room
# above that.
FORMAL_TIMEOUT ?= 3600
FORMAL_BUILD = $(BUILD)/formal

.PHONY: formal

formal:
	@command -v sby > /dev/null || { echo "formal: sby not found on PATH"; exit 1; }
	@mkdir -p $(FORMAL_BUILD)
	@for proof in $(FORMAL_PROOFS); do rm -f $(FORMAL_BUILD)/$${proof/:/_}.result; done
	@printf '%s\n' $(FORMAL_PROOFS) | xargs -P $(JOBS) -I{} formal/run_proof.sh {} $(FORMAL_BUILD) $(FORMAL_TIMEOUT)
	@failed=0; \
	for proof in $(FORMAL_PROOFS); do \
	  result=$(FORMAL_BUILD)/$${proof/:/_}.result; \
	  if [[ -f $$result ]]; then cat $$result; else echo "formal $${proof/:/_}: fail no result"; fi; \
	  grep -q ': pass (' $$result 2>/dev/null || failed=1; \
	done; \
	exit $$failed
