// Write port register of ev_perm. The chosen row goes into a port register that
// drives the lanes' write port, with a skid register behind it, so every signal
// of the port leaves a flop and the lanes' ready only loads these registers. The
// mask writer and the engine count a row as written when the port register is
// taken, because only then is it in the register file.
module ev_perm_wr_port
  import ev_pkg::*;
  import ev_perm_pkg::*;
(
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic                             push_valid_i,
    output logic                             push_ready_o,
    input  wr_entry_t                        push_i,
           ev_vrf_wr_if.src                  vrf_wr,
    output logic                             taken_o,
    output logic                             taken_mask_wr_o,
    output logic                             taken_last_o,
    output logic            [STEP_CNT_W-1:0] taken_count_o,
    output logic            [      ID_W-1:0] taken_id_o,
    output logic                             mask_rows_o,
    output logic                             eng_rows_o,
    output logic                             busy_o
);

  logic port_valid_q;
  wr_entry_t port_q;
  logic skid_valid_q;
  wr_entry_t skid_q;
  logic push;
  logic port_free;

  assign push_ready_o = !skid_valid_q;
  assign push = push_valid_i && !skid_valid_q;
  assign port_free = !port_valid_q || vrf_wr.ready;

  // Valids
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      port_valid_q <= 1'b0;
      skid_valid_q <= 1'b0;
    end else if (port_free) begin
      port_valid_q <= skid_valid_q || push;
      skid_valid_q <= 1'b0;
    end else if (push) begin
      skid_valid_q <= 1'b1;
    end
  end

  // The skid register takes every row pushed onto an occupied port, so its
  // enable does not wait for the lanes' ready
  always_ff @(posedge clk_i) begin
    if (push && port_valid_q) skid_q <= push_i;
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      port_q <= '0;
    end else if (port_free && (skid_valid_q || push)) begin
      port_q <= skid_valid_q ? skid_q : push_i;
    end
  end

  assign vrf_wr.valid = port_valid_q;
  assign vrf_wr.id = port_q.id;
  assign vrf_wr.row = port_q.row;
  assign vrf_wr.data = port_q.data;
  assign vrf_wr.be = port_q.be;

  // Rows leaving and rows held
  assign taken_o = port_valid_q && vrf_wr.ready;
  assign taken_mask_wr_o = port_q.mask_wr;
  assign taken_last_o = port_q.last;
  assign taken_count_o = port_q.count;
  assign taken_id_o = port_q.id;

  assign mask_rows_o = (port_valid_q && port_q.mask_wr) || (skid_valid_q && skid_q.mask_wr);
  assign eng_rows_o = (port_valid_q && !port_q.mask_wr) || (skid_valid_q && !skid_q.mask_wr);
  assign busy_o = port_valid_q || skid_valid_q;

endmodule
