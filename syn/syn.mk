# Slow-corner synthesis and timing runs on ASAP7

BUILD ?= build
SYN_DIR ?= $(BUILD)/syn/ev_top
FMA_SYN_DIR ?= $(BUILD)/syn/fma
SB_SYN_DIR ?= $(BUILD)/syn/sb
FDIV_SYN_DIR ?= $(BUILD)/syn/fdiv
PERM_SYN_DIR ?= $(BUILD)/syn/perm
LANE_SYN_DIR ?= $(BUILD)/syn/lane
RED_SYN_DIR ?= $(BUILD)/syn/red
LSU_SYN_DIR ?= $(BUILD)/syn/lsu

.PHONY: synth synth-sb synth-fma synth-fdiv synth-perm synth-red synth-lane synth-lsu

# ev_top at 2.5 ns before placement, cells per unit in stat.txt, worst paths in timing.rpt
synth:
	mkdir -p $(SYN_DIR)
	TMPDIR=/tmp SYN_TOP=ev_top SYN_F=rtl/ev_top.f SYN_DIR=$(SYN_DIR) \
	  yosys -q -l $(SYN_DIR)/synth.log -c syn/synth.tcl
	SYN_TOP=ev_top SYN_DIR=$(SYN_DIR) sta -no_splash -exit syn/sta.tcl > $(SYN_DIR)/timing.rpt
	python3 syn/summary.py $(SYN_DIR)

# One lane (lane 0) with its four units, interface ports flattened to pins
synth-lane:
	mkdir -p $(LANE_SYN_DIR)
	TMPDIR=/tmp SYN_TOP=ev_lane SYN_F=syn/lane.f SYN_DIR=$(LANE_SYN_DIR) \
	  yosys -q -l $(LANE_SYN_DIR)/synth.log -c syn/synth.tcl
	SYN_TOP=ev_lane SYN_DIR=$(LANE_SYN_DIR) sta -no_splash -exit syn/sta.tcl > $(LANE_SYN_DIR)/timing.rpt
	python3 syn/summary.py $(LANE_SYN_DIR)

# ev_lsu alone, cells per LSU block
synth-lsu:
	mkdir -p $(LSU_SYN_DIR)
	TMPDIR=/tmp SYN_TOP=ev_lsu SYN_F=syn/lsu.f SYN_DIR=$(LSU_SYN_DIR) \
	  yosys -q -l $(LSU_SYN_DIR)/synth.log -c syn/synth.tcl
	SYN_TOP=ev_lsu SYN_DIR=$(LSU_SYN_DIR) sta -no_splash -exit syn/sta.tcl > $(LSU_SYN_DIR)/timing.rpt
	python3 syn/summary.py $(LSU_SYN_DIR)

# ev_sb_core alone with the eight progress ports of ev_sb
synth-sb:
	mkdir -p $(SB_SYN_DIR)
	TMPDIR=/tmp SYN_TOP=ev_sb_core SYN_F=syn/sb.f SYN_PARAMS="NUM_PROG=8" SYN_DIR=$(SB_SYN_DIR) \
	  yosys -q -l $(SB_SYN_DIR)/synth.log -c syn/synth.tcl
	SYN_TOP=ev_sb_core SYN_DIR=$(SB_SYN_DIR) sta -no_splash -exit syn/sta.tcl > $(SB_SYN_DIR)/timing.rpt
	python3 syn/summary.py $(SB_SYN_DIR)

# ev_fma at 2.5 ns, worst path in $(FMA_SYN_DIR)/timing.rpt
synth-fma:
	mkdir -p $(FMA_SYN_DIR)
	TMPDIR=/tmp FMA_SYN_DIR=$(FMA_SYN_DIR) yosys -q -l $(FMA_SYN_DIR)/synth.log -c syn/fma/synth.tcl
	FMA_SYN_DIR=$(FMA_SYN_DIR) sta -no_splash -exit syn/fma/sta.tcl | tee $(FMA_SYN_DIR)/sta.log

# ev_fdiv alone at 2.5 ns, cells in stat.txt, worst paths in timing.rpt
synth-fdiv:
	mkdir -p $(FDIV_SYN_DIR)
	TMPDIR=/tmp SYN_TOP=ev_fdiv SYN_F=syn/fdiv.f SYN_DIR=$(FDIV_SYN_DIR) \
	  yosys -q -l $(FDIV_SYN_DIR)/synth.log -c syn/synth.tcl
	SYN_TOP=ev_fdiv SYN_DIR=$(FDIV_SYN_DIR) sta -no_splash -exit syn/sta.tcl > $(FDIV_SYN_DIR)/timing.rpt
	python3 syn/summary.py $(FDIV_SYN_DIR)

# ev_perm alone at 2.5 ns through a flat-port wrapper, with the port constraints of synth
synth-perm:
	mkdir -p $(PERM_SYN_DIR)
	TMPDIR=/tmp SYN_TOP=ev_perm_syn SYN_F=syn/perm.f SYN_DIR=$(PERM_SYN_DIR) \
	  yosys -q -l $(PERM_SYN_DIR)/synth.log -c syn/synth.tcl
	SYN_TOP=ev_perm_syn SYN_DIR=$(PERM_SYN_DIR) sta -no_splash -exit syn/sta.tcl > $(PERM_SYN_DIR)/timing.rpt
	python3 syn/summary.py $(PERM_SYN_DIR)

# ev_red alone at 2.5 ns through a flat-port wrapper; the lane trees are in synth-lane
synth-red:
	mkdir -p $(RED_SYN_DIR)
	TMPDIR=/tmp SYN_TOP=ev_red_syn SYN_F=syn/red.f SYN_DIR=$(RED_SYN_DIR) \
	  yosys -q -l $(RED_SYN_DIR)/synth.log -c syn/synth.tcl
	SYN_TOP=ev_red_syn SYN_DIR=$(RED_SYN_DIR) sta -no_splash -exit syn/sta.tcl > $(RED_SYN_DIR)/timing.rpt
	python3 syn/summary.py $(RED_SYN_DIR)

# Netlist checks outside CI, on the netlist that make synth wrote
NETLIST_DIR ?= $(BUILD)/netlist
ASAP7_CELLS := $(FLOW_HOME)/platforms/asap7/verilog/stdcell

.PHONY: netlist-sim netlist-xreset

$(SYN_DIR)/netlist.v:
	@echo "no netlist in $(SYN_DIR): run make synth first"; exit 1

# smoke and fma_loop_64 in Verilator on the netlist, cells replaced by their Liberty functions
netlist-sim: $(SYN_DIR)/netlist.v
	mkdir -p $(NETLIST_DIR)
	SYN_DIR=$(SYN_DIR) SYN_TOP=ev_top NETLIST_OUT=$(NETLIST_DIR)/ev_top_sim.v \
	  yosys -q -l $(NETLIST_DIR)/yosys.log -c syn/netlist/sim_netlist.tcl
	$(VERILATOR) $(DVTOP_FLAGS) -DEV_NETLIST -Mdir $(NETLIST_DIR)/obj -o ev_tb_netlist \
	  rtl/ev_pkg.sv $(NETLIST_DIR)/ev_top_sim.v syn/netlist/fakeregfile_128x64.sv $(DVTOP_TB) \
	  > $(NETLIST_DIR)/build.log 2>&1 || { tail -40 $(NETLIST_DIR)/build.log; exit 1; }
	DVTOP_BIN=$(NETLIST_DIR)/obj/ev_tb_netlist python3 dv/run_tests.py dv/netlist/netlist.list \
	  --known /dev/null --logdir $(NETLIST_DIR)/logs

# Reset from X in Icarus with the platform's cell models; every control output must be known
netlist-xreset: $(SYN_DIR)/netlist.v
	mkdir -p $(NETLIST_DIR)
	iverilog -g2012 -o $(NETLIST_DIR)/xreset.vvp -s ev_xreset_tb \
	  dv/netlist/ev_xreset_tb.v $(SYN_DIR)/netlist.v syn/netlist/fakeregfile_128x64.sv \
	  $(wildcard $(ASAP7_CELLS)/*RVT*.v) $(ASAP7_CELLS)/empty.v > $(NETLIST_DIR)/xreset.log 2>&1 \
	  || { tail -40 $(NETLIST_DIR)/xreset.log; exit 1; }
	vvp -n $(NETLIST_DIR)/xreset.vvp | tee -a $(NETLIST_DIR)/xreset.log | grep -q "^xreset: PASS" \
	  || { grep "^xreset" $(NETLIST_DIR)/xreset.log; exit 1; }
	grep "^xreset" $(NETLIST_DIR)/xreset.log

# Layout of every block with the OpenROAD flow in $(FLOW_HOME), outside CI.
# The blocks and their sizes are in syn/pnr/config.mk. A block that is placed
# as a macro inside another is laid out first and writes its abstract. Two
# blocks can run at once with make -j2.
PNR_DIR ?= $(BUILD)/pnr
PNR_MACRO_BLOCKS = seq_iq fma ialu cvt fdiv lane_red vrf_bank perm_plan perm_pass \
  perm_cmp perm_mwr red_fsum red_int lsu_chk lsu_rd_itab lsu_rd_ag lsu_segbuf lsu_wr
PNR_BLOCKS = cmt seq sb $(PNR_MACRO_BLOCKS) vrf lane perm red lsu v0_bcast lane_join mask_join
PNR_FLOW = cd $(PNR_DIR) && $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath syn/pnr/config.mk) \
  WORK_HOME=$(abspath $(PNR_DIR))

.PHONY: pnr
pnr: $(addprefix pnr-,$(PNR_BLOCKS))
	python3 syn/pnr/report.py $(PNR_DIR) $(PNR_BLOCKS) > $(PNR_DIR)/summary.txt; \
	  status=$$?; cat $(PNR_DIR)/summary.txt; exit $$status

# A failing flow step leaves its reports missing, which the summary reports as a failure
pnr-%:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	mkdir -p $(PNR_DIR)
	-$(PNR_FLOW) BLOCK=$* finish $(if $(filter $*,$(PNR_MACRO_BLOCKS)),generate_abstract) > $(abspath $(PNR_DIR))/$*.log 2>&1

pnr-seq: pnr-seq_iq
pnr-vrf: pnr-vrf_bank
pnr-lane: pnr-fma pnr-ialu pnr-cvt pnr-fdiv pnr-lane_red pnr-vrf_bank
pnr-perm: pnr-perm_plan pnr-perm_pass pnr-perm_cmp pnr-perm_mwr
pnr-red: pnr-red_fsum pnr-red_int
pnr-lsu: pnr-lsu_chk pnr-lsu_rd_itab pnr-lsu_rd_ag pnr-lsu_segbuf pnr-lsu_wr

# Minimum input delay of the layout blocks against the neighbour model
.PHONY: hold-budget
hold-budget:
	mkdir -p $(PNR_DIR)
	-sta -no_splash -exit syn/pnr/budget.tcl > $(PNR_DIR)/budget.txt 2>&1
	grep -E "^(neighbour|budget)" $(PNR_DIR)/budget.txt
	grep -q "^budget: PASS" $(PNR_DIR)/budget.txt
