// AXI4 slave with random latency, backpressure, error injection and protocol checks
module ev_axi_slave_bfm
  import ev_tb_pkg::*;
  import ev_ref_mem_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic [  3:0] awid,
    input  logic [ 55:0] awaddr,
    input  logic [  7:0] awlen,
    input  logic [  2:0] awsize,
    input  logic [  1:0] awburst,
    input  logic         awvalid,
    output logic         awready,
    input  logic [255:0] wdata,
    input  logic [ 31:0] wstrb,
    input  logic         wlast,
    input  logic         wvalid,
    output logic         wready,
    output logic [  3:0] bid,
    output logic [  1:0] bresp,
    output logic         bvalid,
    input  logic         bready,
    input  logic [  3:0] arid,
    input  logic [ 55:0] araddr,
    input  logic [  7:0] arlen,
    input  logic [  2:0] arsize,
    input  logic [  1:0] arburst,
    input  logic         arvalid,
    output logic         arready,
    output logic [  3:0] rid,
    output logic [255:0] rdata,
    output logic [  1:0] rresp,
    output logic         rlast,
    output logic         rvalid,
    input  logic         rready
);

  // Configuration, set by the tests
  int latency_min = 2;
  int latency_max = 12;
  int ar_ready_pct = 100;
  int aw_ready_pct = 100;
  int w_ready_pct = 100;
  int r_valid_pct = 100;
  int b_valid_pct = 100;
  bit b_ready_check = 1;

  // +AXI_EXTRA_LATENCY adds to every drawn latency, whatever the test sets
  int extra_latency = 0;
  initial if (!$value$plusargs("AXI_EXTRA_LATENCY=%d", extra_latency)) extra_latency = 0;

  // Error windows on physical addresses: [lo, hi) answered SLVERR or DECERR
  typedef struct {
    longint unsigned lo;
    longint unsigned hi;
    logic [1:0] resp;
  } err_window_t;
  err_window_t err_windows[$];

  // Measurements
  longint first_r_cycle = -1;
  longint first_w_cycle = -1;
  longint first_aw_cycle = -1;
  longint unsigned r_beats = 0;
  longint unsigned w_beats = 0;
  longint unsigned ar_count = 0;
  longint unsigned aw_count = 0;
  int max_outstanding_reads = 0;
  longint unsigned error_addrs[$];

  typedef struct {
    longint unsigned addr;
    int beats;
    longint ready_cycle;
  } burst_t;

  burst_t read_q[$];
  burst_t write_q[$];
  burst_t bresp_q[$];
  logic [1:0] bresp_of_q[$];
  int r_beat;
  int w_beat;
  logic [1:0] w_burst_resp;
  int outstanding_reads;

  function automatic void clear_measurements();
    first_r_cycle = -1;
    first_w_cycle = -1;
    first_aw_cycle = -1;
    r_beats = 0;
    w_beats = 0;
    ar_count = 0;
    aw_count = 0;
    max_outstanding_reads = 0;
  endfunction

  function automatic logic [1:0] resp_for(longint unsigned addr);
    foreach (err_windows[k])
    if (addr >= err_windows[k].lo && addr < err_windows[k].hi) return err_windows[k].resp;
    return 2'b00;
  endfunction

  function automatic int draw_latency();
    return rnd_range_of(RNG_AXI, latency_min, latency_max) + extra_latency;
  endfunction

  // Address channel checks
  function automatic void check_addr(string ch, logic [55:0] addr, logic [7:0] len,
                                     logic [2:0] size, logic [1:0] burst, logic [3:0] id);
    if (size != 3'd5) tb_error($sformatf("AXI %s: AxSIZE %0d, only 5 is allowed", ch, size));
    if (burst != 2'b01) tb_error($sformatf("AXI %s: AxBURST %0d is not INCR", ch, burst));
    if (id != 0) tb_error($sformatf("AXI %s: ID %0d, the VPU uses ID 0", ch, id));
    if (addr[4:0] != 0)
      tb_error($sformatf("AXI %s: address 0x%0h not aligned to 32 bytes", ch, addr));
    if ({1'b0, addr[11:0]} + 13'(({5'd0, len} + 13'd1) * 13'd32) > 13'd4096)
      tb_error($sformatf("AXI %s: burst at 0x%0h len %0d crosses 4 KiB", ch, addr, len));
    if (len > 1) tb_error($sformatf("AXI %s: burst length %0d beats", ch, len + 1));
  endfunction

  // Handshake stability checks on master outputs
  logic        ar_pending;
  logic [55:0] ar_addr_q;
  logic [ 7:0] ar_len_q;
  logic        aw_pending;
  logic [55:0] aw_addr_q;
  logic [ 7:0] aw_len_q;
  logic        w_pending;
  logic [255:0] w_data_q;
  logic [31:0] w_strb_q;
  logic        w_last_q;

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      ar_pending <= 0;
      aw_pending <= 0;
      w_pending <= 0;
    end else begin
      if (ar_pending && (!arvalid || araddr != ar_addr_q || arlen != ar_len_q))
        tb_error("AXI AR: valid dropped or payload changed before ready");
      if (aw_pending && (!awvalid || awaddr != aw_addr_q || awlen != aw_len_q))
        tb_error("AXI AW: valid dropped or payload changed before ready");
      if (w_pending && (!wvalid || wdata != w_data_q || wstrb != w_strb_q || wlast != w_last_q))
        tb_error("AXI W: valid dropped or payload changed before ready");
      ar_pending <= arvalid && !arready;
      ar_addr_q <= araddr;
      ar_len_q <= arlen;
      aw_pending <= awvalid && !awready;
      aw_addr_q <= awaddr;
      aw_len_q <= awlen;
      w_pending <= wvalid && !wready;
      w_data_q <= wdata;
      w_strb_q <= wstrb;
      w_last_q <= wlast;
    end
  end

  // Outputs change at the falling edge, inputs are sampled at the rising edge
  initial begin
    arready = 0;
    awready = 0;
    wready = 0;
    rvalid = 0;
    bvalid = 0;
    rid = 0;
    bid = 0;
    rdata = 0;
    rresp = 0;
    rlast = 0;
    bresp = 0;
    r_beat = 0;
    w_beat = 0;
    w_burst_resp = 0;
    outstanding_reads = 0;
  end

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      read_q.delete();
      write_q.delete();
      bresp_q.delete();
      bresp_of_q.delete();
      r_beat = 0;
      w_beat = 0;
      w_burst_resp = 0;
      outstanding_reads = 0;
    end else begin
      // AR
      if (arvalid && arready) begin
        burst_t b;
        check_addr("AR", araddr, arlen, arsize, arburst, arid);
        b.addr = araddr;
        b.beats = int'(arlen) + 1;
        b.ready_cycle = longint'(cycle) + draw_latency();
        read_q.push_back(b);
        if (verbose) tb_info($sformatf("axi AR 0x%0h len %0d", araddr, arlen));
        ar_count++;
        outstanding_reads++;
        if (outstanding_reads > max_outstanding_reads) max_outstanding_reads = outstanding_reads;
        if (outstanding_reads > 32)
          tb_error($sformatf("AXI: %0d read bursts outstanding, at most 32 allowed",
                             outstanding_reads));
      end
      // R
      if (rvalid && rready) begin
        if (first_r_cycle < 0) first_r_cycle = longint'(cycle);
        r_beats++;
        r_beat++;
        if (r_beat == read_q[0].beats) begin
          void'(read_q.pop_front());
          r_beat = 0;
          outstanding_reads--;
        end
      end
      // AW
      if (awvalid && awready) begin
        burst_t b;
        check_addr("AW", awaddr, awlen, awsize, awburst, awid);
        b.addr = awaddr;
        b.beats = int'(awlen) + 1;
        b.ready_cycle = 0;
        write_q.push_back(b);
        if (verbose) tb_info($sformatf("axi AW 0x%0h len %0d", awaddr, awlen));
        aw_count++;
        if (first_aw_cycle < 0) first_aw_cycle = longint'(cycle);
      end
      // W, taken only behind its AW
      if (wvalid && wready) begin
        automatic longint unsigned beat_addr = (write_q[0].addr & ~64'h1F) + longint'(32 * w_beat);
        automatic logic [1:0] beat_resp = resp_for(beat_addr);
        if (first_w_cycle < 0) first_w_cycle = longint'(cycle);
        w_beats++;
        if (wlast != (w_beat == write_q[0].beats - 1))
          tb_error($sformatf("AXI W: WLAST %0d on beat %0d of a %0d-beat burst at 0x%0h",
                             wlast, w_beat, write_q[0].beats, write_q[0].addr));
        if (w_beat == 0 && (wstrb & ((32'd1 << write_q[0].addr[4:0]) - 1)) != 0)
          tb_error($sformatf("AXI W: WSTRB 0x%08h below the start address 0x%0h", wstrb,
                             write_q[0].addr));
        for (int k = 0; k < 32; k++) begin
          if (wstrb[k]) begin
            automatic longint unsigned pa = beat_addr + longint'(k);
            automatic byte unsigned value = wdata[8*k+:8];
            automatic bit ok = 0;
            if (scalar_guard.exists(pa) && value != scalar_guard[pa])
              tb_error($sformatf({"AXI W: byte 0x%0h written with 0x%02h over a scalar store of",
                                  " 0x%02h that no younger vector store writes"}, pa, value,
                                 scalar_guard[pa]));
            if (ev_ref_model_pkg::wild_writes.exists(pa)) ok = 1;
            else if (expected_writes.exists(pa)) ok = expected_writes[pa][value];
            if (!ok && writes_before_reset.exists(pa) && writes_before_reset[pa][value])
              tb_error($sformatf({"AXI W: byte 0x%0h written with 0x%02h, which only a store",
                                  " accepted before the reset writes"}, pa, value));
            else if (!ok)
              tb_error($sformatf("AXI W: byte 0x%0h written with 0x%02h, no store writes that",
                                 pa, value));
            bus_mem[pa] = value;
          end
        end
        if (beat_resp != 0 && w_burst_resp == 0) begin
          w_burst_resp = beat_resp;
          error_addrs.push_back(beat_addr);
        end
        w_beat++;
        if (w_beat == write_q[0].beats) begin
          automatic burst_t b = write_q.pop_front();
          b.ready_cycle = longint'(cycle) + draw_latency();
          bresp_q.push_back(b);
          bresp_of_q.push_back(w_burst_resp);
          w_beat = 0;
          w_burst_resp = 0;
        end
      end
      // B
      if (bvalid && bready) begin
        void'(bresp_q.pop_front());
        void'(bresp_of_q.pop_front());
      end
    end
  end

  // Drive the slave outputs for the next rising edge
  always @(negedge clk_i) begin
    if (!rst_ni) begin
      arready <= 0;
      awready <= 0;
      wready <= 0;
      rvalid <= 0;
      bvalid <= 0;
      rlast <= 0;
    end else begin
      arready <= rnd_pct_of(RNG_AXI, ar_ready_pct);
      awready <= rnd_pct_of(RNG_AXI, aw_ready_pct);
      wready <= (write_q.size() > 0) && rnd_pct_of(RNG_AXI, w_ready_pct);

      // R holds its beat until taken
      if (!(rvalid && !rready_q)) begin
        if (read_q.size() > 0 && read_q[0].ready_cycle <= longint'(cycle) &&
            rnd_pct_of(RNG_AXI, r_valid_pct)) begin
          automatic longint unsigned beat_addr = (read_q[0].addr & ~64'h1F) + longint'(32 * r_beat);
          logic [255:0] data;
          automatic logic [1:0] resp = resp_for(beat_addr);
          for (int k = 0; k < 32; k++) data[8*k+:8] = bus_read(beat_addr + longint'(k));
          // bytes below an unaligned start address are not part of the transfer
          if (r_beat == 0)
            for (int k = 0; k < 32; k++)
            if (k < int'(read_q[0].addr[4:0])) data[8*k+:8] = rnd64_of(RNG_AXI)[7:0];
          if (resp != 0) error_addrs.push_back(beat_addr);
          rvalid <= 1;
          rdata <= data;
          rresp <= resp;
          rlast <= (r_beat == read_q[0].beats - 1);
          rid <= 0;
        end else begin
          rvalid <= 0;
          rdata <= {8{rnd64_of(RNG_AXI)[31:0]}};
        end
      end

      if (!(bvalid && !bready_q)) begin
        if (bresp_q.size() > 0 && bresp_q[0].ready_cycle <= longint'(cycle) &&
            rnd_pct_of(RNG_AXI, b_valid_pct)) begin
          bvalid <= 1;
          bresp <= bresp_of_q[0];
          bid <= 0;
        end else begin
          bvalid <= 0;
        end
      end
    end
  end

  // Ready as the VPU drove it at the last rising edge
  logic rready_q;
  logic bready_q;
  always @(posedge clk_i) begin
    rready_q <= rready;
    bready_q <= bready;
  end

  function automatic int writes_pending();
    return write_q.size() + bresp_q.size();
  endfunction

  function automatic int reads_pending();
    return read_q.size();
  endfunction

endmodule
