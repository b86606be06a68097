// Store interleave of the write pipe. The field rows of a unit-stride segment
// store arrive group by group, field 0 first, each with the byte enables of its
// segments. Each field row is spread to the segment stride and shifted up to its
// field, so the nf+1 field rows of group g fill one bank with stream rows
// g*(nf+1) to g*(nf+1)+nf in memory order. A closed bank is read out one stream
// row per cycle while the other bank fills, and only the rows inside the range
// leave. The bank keeps one enable bit per segment, and each stream row takes
// its byte enables from the bits of the segments it holds.
module ev_lsu_segst
  import ev_pkg::*;
  import ev_lsu_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // field rows in group order, every field of every group of the range
    input  logic                     in_valid_i,
    input  logic [    TAB_IDX_W-1:0] in_tab_i,
    input  logic [    REL_ROW_W-1:0] in_row_i,
    input  logic [        ROW_W-1:0] in_data_i,
    input  logic [    ROW_BYTES-1:0] in_be_i,
    input  logic [              2:0] in_nf_i,
    input  logic [              1:0] in_eew_i,
    input  logic [FIELD_SHIFT_W-1:0] in_field_shift_i,
    input  logic [    REL_ROW_W-1:0] in_first_i,
    input  logic [    REL_ROW_W-1:0] in_last_i,
    output logic                     in_ready_o,

    // stream rows of the range in increasing order
    output logic                 out_valid_o,
    output logic [TAB_IDX_W-1:0] out_tab_o,
    output logic [REL_ROW_W-1:0] out_row_o,
    output logic [    ROW_W-1:0] out_data_o,
    output logic [ROW_BYTES-1:0] out_be_o,
    input  logic                 out_ready_i
);

  localparam int unsigned BANKS = 2;
  localparam int unsigned BANK_ROWS = 8;
  localparam int unsigned BANK_BYTES = BANK_ROWS * ROW_BYTES;
  localparam int unsigned POS_W = $clog2(BANK_ROWS);
  localparam int unsigned SHIFT_W = 6;
  localparam int unsigned CFG_W = 5;

  // Banks
  logic [BANKS-1:0] full_q;
  logic [BANKS-1:0][TAB_IDX_W-1:0] tab_q;
  logic [BANKS-1:0][REL_ROW_W-1:0] base_q;
  logic [BANKS-1:0][POS_W-1:0] pos_q;
  logic [BANKS-1:0][POS_W-1:0] end_q;
  // kept for the bound checker, which follows the rows of one store
  /* verilator lint_off UNUSEDSIGNAL */
  logic [BANKS-1:0] final_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [BANKS-1:0][BANK_ROWS-1:0][ROW_W-1:0] data_q;
  logic [BANKS-1:0][ROW_BYTES-1:0] active_q;
  logic [BANKS-1:0][2:0] nf_q;
  logic [BANKS-1:0][1:0] eew_q;
  logic fill_q;
  logic read_q;

  // Field and group of the incoming row
  logic [REL_ROW_W-1:0] group;
  logic [2:0] field;
  logic [REL_ROW_W-1:0] group_base;
  logic [REL_ROW_W-1:0] group_top;
  logic [POS_W-1:0] first_pos;
  logic [POS_W-1:0] last_pos;
  logic closing;
  logic in_fire;

  assign group = in_row_i & ~(REL_ROW_W'('1) << in_field_shift_i);
  assign field = 3'(in_row_i >> in_field_shift_i);
  assign group_base = group * REL_ROW_W'({1'b0, in_nf_i} + 4'd1);
  assign group_top = group_base + REL_ROW_W'(in_nf_i);
  assign first_pos = (in_first_i > group_base) ? POS_W'(in_first_i - group_base) : '0;
  assign last_pos = (in_last_i < group_top) ? POS_W'(in_last_i - group_base) : in_nf_i;
  assign closing = field == in_nf_i;
  assign in_ready_o = !full_q[fill_q];
  assign in_fire = in_valid_i && in_ready_o;

  // Spread: byte k of unit i goes to byte i * (nf + 1) * EEW + k, a sparse
  // fan-out with one source per configuration
  logic [CFG_W-1:0] config_sel;
  logic [BANK_BYTES-1:0][7:0] spread_data;
  logic [BANK_BYTES-1:0] spread_we;

  assign config_sel = {in_nf_i, in_eew_i};

  always_comb begin
    int unsigned dst;
    dst = 0;
    spread_data = '0;
    spread_we = '0;
    for (int n = 1; n < 8; n++) begin
      for (int e = 0; e < 4; e++) begin
        if (config_sel == CFG_W'(n * 4 + e)) begin
          for (int b = 0; b < ROW_BYTES; b++) begin
            dst = (b >> e) * (n + 1) * (1 << e) + (b % (1 << e));
            spread_data[dst] = in_data_i[b*8+:8];
            spread_we[dst] = 1'b1;
          end
        end
      end
    end
  end

  // segment enables of the group, one bit per unit of the field row
  logic [ROW_BYTES-1:0] in_active;

  always_comb begin
    in_active = '0;
    for (int e = 0; e < 4; e++) begin
      if (in_eew_i == 2'(e)) begin
        for (int i = 0; i < (ROW_BYTES >> e); i++) in_active[i] = in_be_i[i<<e];
      end
    end
  end

  // Shift up to the field, by field * EEW bytes
  logic [SHIFT_W-1:0] amount;
  logic [BANK_BYTES*8-1:0] shifted_data;
  logic [BANK_BYTES-1:0] shifted_we;

  assign amount = SHIFT_W'(field) << in_eew_i;

  always_comb begin
    shifted_data = spread_data;
    shifted_we   = spread_we;
    for (int k = 0; k < SHIFT_W; k++) begin
      if (amount[k]) begin
        shifted_data = shifted_data << (8 * (1 << k));
        shifted_we   = shifted_we << (1 << k);
      end
    end
  end

  // Read side
  logic out_end;
  logic out_fire;

  assign out_valid_o = full_q[read_q];
  assign out_tab_o   = tab_q[read_q];
  assign out_row_o   = base_q[read_q] + REL_ROW_W'(pos_q[read_q]);
  assign out_data_o  = data_q[read_q][pos_q[read_q]];

  // byte b of stream row j belongs to segment (j * 32 + b) / ((nf + 1) * EEW)
  logic [CFG_W-1:0] read_config;
  logic [POS_W-1:0] read_pos;
  logic [ROW_BYTES-1:0] read_active;

  assign read_config = {nf_q[read_q], eew_q[read_q]};
  assign read_pos = pos_q[read_q];
  assign read_active = active_q[read_q];

  for (genvar b = 0; b < ROW_BYTES; b++) begin : g_be
    always_comb begin
      out_be_o[b] = 1'b0;
      for (int n = 1; n < 8; n++) begin
        for (int e = 0; e < 4; e++) begin
          for (int j = 0; j <= n; j++) begin
            if ((read_config == CFG_W'(n * 4 + e)) && (read_pos == POS_W'(j))) begin
              out_be_o[b] = read_active[(j*ROW_BYTES+b)/((n+1)*(1<<e))];
            end
          end
        end
      end
    end
  end

  assign out_end  = pos_q[read_q] == end_q[read_q];
  assign out_fire = out_valid_o && out_ready_i;

  // bank state
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      full_q <= '0;
      tab_q <= '0;
      base_q <= '0;
      pos_q <= '0;
      end_q <= '0;
      final_q <= '0;
      active_q <= '0;
      nf_q <= '0;
      eew_q <= '0;
      fill_q <= 1'b0;
      read_q <= 1'b0;
    end else begin
      // a bank closes with the last field of its group
      if (in_fire && closing) begin
        full_q[fill_q] <= 1'b1;
        tab_q[fill_q] <= in_tab_i;
        base_q[fill_q] <= group_base;
        pos_q[fill_q] <= first_pos;
        end_q[fill_q] <= last_pos;
        final_q[fill_q] <= (in_last_i <= group_top);
        active_q[fill_q] <= in_active;
        nf_q[fill_q] <= in_nf_i;
        eew_q[fill_q] <= in_eew_i;
        fill_q <= !fill_q;
      end
      if (out_fire) begin
        if (out_end) begin
          full_q[read_q] <= 1'b0;
          read_q <= !read_q;
        end else begin
          pos_q[read_q] <= pos_q[read_q] + 1'b1;
        end
      end
    end
  end

  // Bank data needs no reset: the fields of a group write every byte of its
  // rows before the bank closes
  always_ff @(posedge clk_i) begin
    if (in_fire) begin
      for (int r = 0; r < BANK_ROWS; r++) begin
        for (int c = 0; c < ROW_BYTES; c++) begin
          if (shifted_we[r*ROW_BYTES+c]) begin
            data_q[fill_q][r][c*8+:8] <= shifted_data[(r*ROW_BYTES+c)*8+:8];
          end
        end
      end
    end
  end

endmodule
