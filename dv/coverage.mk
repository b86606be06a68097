# Line coverage switch shared by the top-level and unit testbench builds

# COVERAGE=1 (set by make coverage and make ci) compiles every testbench with
# --coverage-line and has every run write its own data file to COV_DIR
COVERAGE ?= 0
COV_DIR := $(abspath $(BUILD))/coverage
COV_MODE := $(BUILD)/coverage.mode

# The model of a coverage build is compiled at -O1, because -Os took over twice as long on
# the instrumented code. Its run-once code goes at -O0: the top-level model's coverage setup is
# one function of 27,000 lines, which GCC at -O1 had not compiled after 55 minutes and at -O0
# compiles in under a minute. The unit makefiles put these flags after their own.
ifeq ($(COVERAGE),1)
COV_VFLAGS := --coverage-line dv/coverage.vlt -MAKEFLAGS "OPT_FAST=-O1" -MAKEFLAGS "OPT_SLOW=-O0"
COV_RUN = +verilator+coverage+file+$$(mktemp -u $(COV_DIR)/unit-XXXXXXXX.dat)
$(shell mkdir -p $(COV_DIR))
else
COV_VFLAGS :=
COV_RUN =
endif

# The mode file changes only when COVERAGE does, so every testbench built the other way is
# rebuilt, because the build flags are not in the prerequisites
$(shell mkdir -p $(BUILD); [ "$$(cat $(COV_MODE) 2> /dev/null)" = "$(COVERAGE)" ] \
  || echo "$(COVERAGE)" > $(COV_MODE))
