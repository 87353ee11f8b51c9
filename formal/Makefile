BUILD_DIR ?= ../build/formal
# The longest proofs have taken up to about 1,150 s on a heavily loaded
# machine, so the limit leaves room for a slower CI host. A proof that
# reaches it fails.
PROOF_TIMEOUT ?= 2400

export TMPDIR := /tmp

# Each proof is an sby file and one of its tasks. The longest come first,
# so they start at once when JOBS is below the number of proofs.
PROOFS := thn_regs thn_fsp_bound thn_seq_bound thn_eye_bound thn_apply thn_seq_reach \
  thn_eye_reach thn_lvl thn_gate thn_lvl_reach thn_gate_reach thn_fsp_atomic

file_thn_apply := thn_apply.sby
file_thn_fsp_atomic := thn_fsp.sby atomic
file_thn_fsp_bound := thn_fsp.sby bound
file_thn_regs := thn_regs.sby
file_thn_seq_bound := thn_seq.sby bound
file_thn_seq_reach := thn_seq.sby reach
file_thn_eye_bound := thn_eye.sby bound
file_thn_eye_reach := thn_eye.sby reach
file_thn_lvl := thn_search.sby lvl
file_thn_gate := thn_search.sby gate
file_thn_lvl_reach := thn_search.sby lvl_reach
file_thn_gate_reach := thn_search.sby gate_reach

.PHONY: all clean $(PROOFS)

all: $(PROOFS)

# sby exits non-zero on a failed or unknown proof, and timeout on a proof that does not finish.
$(PROOFS):
	@mkdir -p $(BUILD_DIR)
	@timeout $(PROOF_TIMEOUT) sby -f -d $(BUILD_DIR)/$@ $(file_$@) > $(BUILD_DIR)/$@.log 2>&1 \
	  || { tail -5 $(BUILD_DIR)/$@.log; echo "$@ failed"; exit 1; }
	@echo "$@: $$(grep -o 'DONE.*' $(BUILD_DIR)/$@.log), $$(grep -o 'Elapsed clock[^(]*([^)]*)[^(]*([0-9][0-9]*)' $(BUILD_DIR)/$@.log | grep -o '[0-9]*)$$' | tr -d ')') s"

clean:
	rm -rf $(BUILD_DIR)
