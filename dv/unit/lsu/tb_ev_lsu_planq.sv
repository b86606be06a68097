// ev_lsu_planq against ev_fifo of the same depth, cycle by cycle
`timescale 1ns / 1ps
module tb_ev_lsu_planq;

  localparam int unsigned DEPTH = 40;
  localparam int unsigned CNT_W = $clog2(DEPTH + 1);
  localparam int unsigned CYCLES = 200000;
  localparam int unsigned PHASE = 2000;

  typedef logic [108:0] word_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  logic push_valid;
  logic pop_ready;
  word_t push_data;
  logic ref_push_ready;
  logic ref_pop_valid;
  word_t ref_pop_data;
  logic [CNT_W-1:0] ref_count;
  logic dut_push_ready;
  logic dut_pop_valid;
  word_t dut_pop_data;
  logic [CNT_W-1:0] dut_count;

  ev_fifo #(
      .DEPTH (DEPTH),
      .data_t(word_t)
  ) u_ref (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .flush_i     (1'b0),
      .push_valid_i(push_valid),
      .push_ready_o(ref_push_ready),
      .push_data_i (push_data),
      .pop_valid_o (ref_pop_valid),
      .pop_ready_i (pop_ready),
      .pop_data_o  (ref_pop_data),
      .count_o     (ref_count)
  );

  ev_lsu_planq #(
      .DEPTH (DEPTH),
      .data_t(word_t)
  ) u_dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .push_valid_i(push_valid),
      .push_ready_o(dut_push_ready),
      .push_data_i (push_data),
      .pop_valid_o (dut_pop_valid),
      .pop_ready_i (pop_ready),
      .pop_data_o  (dut_pop_data),
      .count_o     (dut_count)
  );

  // Random push and pop rates, redrawn every phase, with a reset now and then
  int unsigned seed;
  int unsigned errors = 0;
  int unsigned pops = 0;
  int unsigned backed_up = 0;
  int unsigned resets = 0;
  int unsigned push_rate;
  int unsigned pop_rate;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    push_valid = 1'b0;
    pop_ready  = 1'b0;
    push_data  = '0;
    repeat (3) @(posedge clk);
    #0.2 rst_n = 1'b1;
    for (int unsigned cycle = 0; cycle < CYCLES; cycle++) begin
      if (cycle % PHASE == 0) begin
        push_rate = $urandom_range(5, 100);
        pop_rate  = $urandom_range(5, 100);
      end
      if ((cycle % PHASE == PHASE / 2) && ($urandom_range(0, 3) == 0)) begin
        rst_n = 1'b0;
        resets++;
      end else begin
        rst_n = 1'b1;
      end
      push_valid = $urandom_range(1, 100) <= push_rate;
      pop_ready  = $urandom_range(1, 100) <= pop_rate;
      push_data  = {$urandom, $urandom, $urandom, $urandom};
      #0.5;
      if (rst_n) begin
        if ((dut_pop_valid !== ref_pop_valid) || (dut_push_ready !== ref_push_ready) ||
            (dut_count !== ref_count) || (ref_pop_valid && (dut_pop_data !== ref_pop_data))) begin
          errors++;
          if (errors <= 5) begin
            $display("ERROR cycle %0d: valid %b/%b ready %b/%b count %0d/%0d data %h/%h", cycle,
                     dut_pop_valid, ref_pop_valid, dut_push_ready, ref_push_ready, dut_count,
                     ref_count, dut_pop_data, ref_pop_data);
          end
        end
        if (ref_pop_valid && pop_ready) pops++;
        if (u_dut.ram_count_q != '0) backed_up++;
      end
      @(posedge clk);
      #0.2;
    end
    $display("planq: %0d cycles, %0d pops, %0d cycles with entries in the RAM, %0d resets", CYCLES,
             pops, backed_up, resets);
    if ((errors == 0) && (backed_up > CYCLES / 10)) $display("PASS tb_ev_lsu_planq");
    else $display("FAIL tb_ev_lsu_planq: %0d mismatches, %0d cycles backed up", errors, backed_up);
    $finish;
  end

endmodule
