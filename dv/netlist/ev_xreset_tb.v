// Reset of the synthesized ev_top from an unknown state, in Icarus with the cell models

// Every flip-flop starts at X. Inputs are held idle while rst_ni is low for RESET_CYCLES,
// then the control outputs must be 0 or 1 in the last reset cycle and in every cycle of
// CHECK_CYCLES after it. Data outputs are not checked, because their value is only
// defined under their valid. The test prints each control output and ends with one
// PASS or FAIL line.
`timescale 1ns / 10ps
module ev_xreset_tb;

  localparam integer RESET_CYCLES = 4;
  localparam integer CHECK_CYCLES = 16;
  localparam integer NUM_CONTROL = 14;

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  always #1.25 clk = ~clk;

  // Control outputs
  wire issue_ready;
  wire resp_valid;
  wire mmu_req_valid;
  wire mmu_flush_ack;
  wire awvalid;
  wire wvalid;
  wire bready;
  wire arvalid;
  wire rready;
  wire fflags_valid;
  wire vxsat_valid;
  wire drained;
  wire mem_busy;
  wire bus_error;

  // Data outputs
  wire [2:0] resp_kind;
  wire [63:0] resp_value;
  wire [3:0] resp_cause;
  wire [8:0] resp_elem;
  wire [63:0] resp_tval;
  wire [26:0] mmu_req_vpn;
  wire mmu_req_store;
  wire [3:0] awid;
  wire [55:0] awaddr;
  wire [7:0] awlen;
  wire [2:0] awsize;
  wire [1:0] awburst;
  wire [255:0] wdata;
  wire [31:0] wstrb;
  wire wlast;
  wire [3:0] arid;
  wire [55:0] araddr;
  wire [7:0] arlen;
  wire [2:0] arsize;
  wire [1:0] arburst;
  wire [4:0] fflags;
  wire [55:0] bus_error_addr;

  ev_top u_dut (
      .clk_i                  (clk),
      .rst_ni                 (rst_n),
      .issue_valid_i          (1'b0),
      .issue_ready_o          (issue_ready),
      .issue_insn_i           (32'd0),
      .issue_rs1_i            (64'd0),
      .issue_rs2_i            (64'd0),
      .issue_frm_i            (3'd0),
      .issue_vxrm_i           (2'd0),
      .issue_trap_taken_i     (1'b0),
      .resp_valid_o           (resp_valid),
      .resp_ready_i           (1'b1),
      .resp_kind_o            (resp_kind),
      .resp_value_o           (resp_value),
      .resp_cause_o           (resp_cause),
      .resp_elem_o            (resp_elem),
      .resp_tval_o            (resp_tval),
      .mmu_req_valid_o        (mmu_req_valid),
      .mmu_req_ready_i        (1'b1),
      .mmu_req_vpn_o          (mmu_req_vpn),
      .mmu_req_store_o        (mmu_req_store),
      .mmu_resp_valid_i       (1'b0),
      .mmu_resp_ppn_i         (44'd0),
      .mmu_resp_size_i        (2'd0),
      .mmu_resp_read_i        (1'b0),
      .mmu_resp_write_i       (1'b0),
      .mmu_resp_page_fault_i  (1'b0),
      .mmu_resp_access_fault_i(1'b0),
      .mmu_flush_req_i        (1'b0),
      .mmu_flush_ack_o        (mmu_flush_ack),
      .axi_awid_o             (awid),
      .axi_awaddr_o           (awaddr),
      .axi_awlen_o            (awlen),
      .axi_awsize_o           (awsize),
      .axi_awburst_o          (awburst),
      .axi_awvalid_o          (awvalid),
      .axi_awready_i          (1'b1),
      .axi_wdata_o            (wdata),
      .axi_wstrb_o            (wstrb),
      .axi_wlast_o            (wlast),
      .axi_wvalid_o           (wvalid),
      .axi_wready_i           (1'b1),
      .axi_bid_i              (4'd0),
      .axi_bresp_i            (2'd0),
      .axi_bvalid_i           (1'b0),
      .axi_bready_o           (bready),
      .axi_arid_o             (arid),
      .axi_araddr_o           (araddr),
      .axi_arlen_o            (arlen),
      .axi_arsize_o           (arsize),
      .axi_arburst_o          (arburst),
      .axi_arvalid_o          (arvalid),
      .axi_arready_i          (1'b1),
      .axi_rid_i              (4'd0),
      .axi_rdata_i            (256'd0),
      .axi_rresp_i            (2'd0),
      .axi_rlast_i            (1'b0),
      .axi_rvalid_i           (1'b0),
      .axi_rready_o           (rready),
      .fflags_valid_o         (fflags_valid),
      .fflags_o               (fflags),
      .vxsat_valid_o          (vxsat_valid),
      .drained_o              (drained),
      .mem_busy_o             (mem_busy),
      .bus_error_o            (bus_error),
      .bus_error_addr_o       (bus_error_addr),
      .bus_error_clear_i      (1'b0)
  );

  wire [NUM_CONTROL-1:0] control = {
    issue_ready, resp_valid, mmu_req_valid, mmu_flush_ack, awvalid, wvalid, bready,
    arvalid, rready, fflags_valid, vxsat_valid, drained, mem_busy, bus_error
  };

  reg [8*16-1:0] names[0:NUM_CONTROL-1];
  integer errors = 0;
  integer cycle;
  integer i;

  initial begin
    names[13] = "issue_ready_o";
    names[12] = "resp_valid_o";
    names[11] = "mmu_req_valid_o";
    names[10] = "mmu_flush_ack_o";
    names[9] = "axi_awvalid_o";
    names[8] = "axi_wvalid_o";
    names[7] = "axi_bready_o";
    names[6] = "axi_arvalid_o";
    names[5] = "axi_rready_o";
    names[4] = "fflags_valid_o";
    names[3] = "vxsat_valid_o";
    names[2] = "drained_o";
    names[1] = "mem_busy_o";
    names[0] = "bus_error_o";

    // Reset from X
    for (cycle = 0; cycle < RESET_CYCLES; cycle = cycle + 1) @(posedge clk);
    #0.5;
    for (i = NUM_CONTROL - 1; i >= 0; i = i - 1) begin
      if (control[i] !== 1'b0 && control[i] !== 1'b1) begin
        $display("xreset: %0s is %b in the last reset cycle", names[i], control[i]);
        errors = errors + 1;
      end
    end
    if (issue_ready !== 1'b0) begin
      $display("xreset: issue_ready_o is %b during reset, expected 0", issue_ready);
      errors = errors + 1;
    end

    // Idle after reset
    rst_n = 1'b1;
    for (cycle = 0; cycle < CHECK_CYCLES; cycle = cycle + 1) begin
      @(posedge clk);
      #0.5;
      for (i = NUM_CONTROL - 1; i >= 0; i = i - 1) begin
        if (control[i] !== 1'b0 && control[i] !== 1'b1) begin
          $display("xreset: %0s is %b in cycle %0d after reset", names[i], control[i], cycle);
          errors = errors + 1;
        end
      end
    end

    for (i = NUM_CONTROL - 1; i >= 0; i = i - 1) $display("xreset: %0s = %b", names[i], control[i]);
    if (errors == 0) $display("xreset: PASS, %0d control outputs known", NUM_CONTROL);
    else $display("xreset: FAIL, %0d unknown values", errors);
    $finish;
  end

endmodule
