# Slow-corner synthesis and timing runs on ASAP7

BUILD ?= build
FMA_SYN_DIR ?= $(BUILD)/syn/fma

.PHONY: synth-fma

# ev_fma at 2.5 ns, worst path in $(FMA_SYN_DIR)/timing.rpt
synth-fma:
	mkdir -p $(FMA_SYN_DIR)
	TMPDIR=/tmp FMA_SYN_DIR=$(FMA_SYN_DIR) yosys -q -l $(FMA_SYN_DIR)/synth.log -c syn/fma/synth.tcl
	FMA_SYN_DIR=$(FMA_SYN_DIR) sta -no_splash -exit syn/fma/sta.tcl | tee $(FMA_SYN_DIR)/sta.log
