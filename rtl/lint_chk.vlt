`verilator_config

// ev_seq_chk checks that every scoreboard range of a new entry ends inside the
// register file. The entry's step count takes no part in that rule.
lint_off -rule UNUSEDSIGNAL -file "*rtl/seq/ev_seq_chk.sv" -match "*'alloc_entry'*"

// ev_seq_lu_chk matches a row against a range by its base and row count only,
// so the rate, and in opnd_in_group the valid bit, of the range go unread.
lint_off -rule UNUSEDSIGNAL -file "*rtl/seq/ev_seq_lu_chk.sv" -match "*'range'*"

// ev_sb_early_chk lands a port counted from its read reports from the first
// report register, so the second register of that port goes unread.
lint_off -rule UNUSEDSIGNAL -file "*rtl/sb/ev_sb_early_chk.sv" -match "*'late_*"
