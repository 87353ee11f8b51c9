BUILD_DIR ?= ../build/formal
PROOF_TIMEOUT ?= 1200

export TMPDIR := /tmp

.PHONY: all clean

# sby exits non-zero on a failed or unknown proof, and timeout on a proof that does not finish.
all:
	mkdir -p $(BUILD_DIR)
	timeout $(PROOF_TIMEOUT) sby -f -d $(BUILD_DIR)/thn_apply thn_apply.sby

clean:
	rm -rf $(BUILD_DIR)
