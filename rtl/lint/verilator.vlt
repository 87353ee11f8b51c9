`verilator_config

// Package constants and types are shared by every unit and build, so each build leaves some unused.
lint_off -rule UNUSEDPARAM -file "*thn_pkg.sv"

// Every unit takes the whole configuration record and reads only its own fields.
lint_off -rule UNUSEDSIGNAL -file "*thn_apply.sv" -match "*'i_cfg'*"
lint_off -rule UNUSEDSIGNAL -file "*thn_seq_walk.sv" -match "*'i_cfg'*"

// The table walk reads the fields that steer it, of the running and of the
// staged entry. The frame, aux, latency and reserved fields go to the frame
// and issue stages.
lint_off -rule UNUSEDSIGNAL -file "*thn_seq_walk.sv" -match "*'i_entry'*"
lint_off -rule UNUSEDSIGNAL -file "*thn_seq_walk.sv" -match "*'i_next'*"

// The power manager reads only the collapse threshold of the configuration.
lint_off -rule UNUSEDSIGNAL -file "*thn_pm.sv" -match "*'i_cfg'*"

// thn_drift reads only the tracking fields of the configuration and the rank, lanes and target
// of a commit. Without in-band tracking the read beats feed nothing.
lint_off -rule UNUSEDSIGNAL -file "*thn_drift.sv" -match "*'i_cfg'*"
lint_off -rule UNUSEDSIGNAL -file "*thn_drift.sv" -match "*'i_commit_data'*"
lint_off -rule UNUSEDSIGNAL -file "*thn_drift.sv" -match "*'i_rd_*"

