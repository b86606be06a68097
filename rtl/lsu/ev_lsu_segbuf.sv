// Segment buffer of the read pipe. The stream rows of a unit-stride segment load
// (its memory range, rotated to the base) collect in one of two banks, and nf+1
// stream rows hold one group of 32/EEW whole segments, which is one row of every
// field. A closed bank is read out one field row per cycle while the other bank
// fills. The read-out network (ev_lsu_seg_pick) sits outside, so this module
// gives the bank being read with the shift and pick pattern of the field.
module ev_lsu_segbuf
  import ev_pkg::*;
  import ev_lsu_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // stream rows in increasing order, each instruction closed by its final entry
    input  logic                     in_valid_i,
    input  logic                     in_has_row_i,
    input  logic                     in_final_i,
    input  logic [    TAB_IDX_W-1:0] in_tab_i,
    input  logic [    REL_ROW_W-1:0] in_row_i,
    input  logic [        ROW_W-1:0] in_data_i,
    input  logic [              2:0] in_nf_i,
    input  logic [              1:0] in_eew_i,
    input  logic [FIELD_SHIFT_W-1:0] in_field_shift_i,
    input  logic [    REL_ROW_W-1:0] in_rows_i,
    output logic                     in_ready_o,

    // field rows, group by group and field 0 first, as group-relative rows
    output logic                   out_valid_o,
    output logic                   out_has_row_o,
    output logic                   out_final_o,
    output logic [  TAB_IDX_W-1:0] out_tab_o,
    output logic [  REL_ROW_W-1:0] out_row_o,
    output logic [ SEG_BANK_W-1:0] out_bank_o,
    output logic [SEG_SHIFT_W-1:0] out_amount_o,
    output logic [  SEG_CFG_W-1:0] out_config_o,
    input  logic                   out_ready_i,

    output logic empty_o
);

  localparam int unsigned BANKS = 2;
  localparam int unsigned BANK_ROWS = SEG_BANK_ROWS;
  localparam int unsigned POS_W = $clog2(BANK_ROWS);
  localparam int unsigned GROUP_W = REL_ROW_W - 1;
  localparam int unsigned RECIP_W = 8;
  localparam int unsigned RECIP_SHIFT = 8;

  // Group of a stream row: row / (nf + 1) by a multiply with ceil(2^8 / (nf + 1)),
  // which is exact for every row number
  function automatic logic [GROUP_W-1:0] row_group(logic [REL_ROW_W-1:0] row, logic [2:0] nf);
    logic [RECIP_W-1:0] recip;
    logic [REL_ROW_W+RECIP_W-1:0] product;
    unique case (nf)
      3'd1: recip = RECIP_W'(128);
      3'd2: recip = RECIP_W'(86);
      3'd3: recip = RECIP_W'(64);
      3'd4: recip = RECIP_W'(52);
      3'd5: recip = RECIP_W'(43);
      3'd6: recip = RECIP_W'(37);
      default: recip = RECIP_W'(32);
    endcase
    product = (REL_ROW_W + RECIP_W)'(row) * (REL_ROW_W + RECIP_W)'(recip);
    return GROUP_W'(product >> RECIP_SHIFT);
  endfunction

  // Banks
  logic [BANKS-1:0] full_q;
  logic [BANKS-1:0] final_q;
  logic [BANKS-1:0] norow_q;
  logic [BANKS-1:0][TAB_IDX_W-1:0] tab_q;
  logic [BANKS-1:0][GROUP_W-1:0] group_q;
  logic [BANKS-1:0][2:0] nf_q;
  logic [BANKS-1:0][1:0] eew_q;
  logic [BANKS-1:0][FIELD_SHIFT_W-1:0] shift_q;
  logic [BANKS-1:0][BANK_ROWS-1:0][ROW_W-1:0] data_q;

  logic open_q;
  logic fill_q;
  logic read_q;
  logic [2:0] field_q;

  // Write side. The open bank is the one before fill_q.
  logic [GROUP_W-1:0] in_group;
  logic [POS_W-1:0] in_pos;
  logic use_row;
  logic open_bank;
  logic same_group;
  logic need_new;
  logic target;
  logic in_fire;

  always_comb begin
    logic [REL_ROW_W-1:0] group_base;
    in_group = row_group(in_row_i, in_nf_i);
    group_base = REL_ROW_W'(in_group) * REL_ROW_W'({1'b0, in_nf_i} + 4'd1);
    in_pos = POS_W'(in_row_i - group_base);
  end

  // rows above the group carry only bytes past the range
  assign use_row = in_has_row_i && (in_row_i < in_rows_i);
  assign open_bank = !fill_q;
  assign same_group = open_q && (group_q[open_bank] == in_group) && (tab_q[open_bank] == in_tab_i);
  assign need_new = use_row ? !same_group : (in_final_i && !open_q);
  assign target = need_new ? fill_q : open_bank;
  assign in_ready_o = !need_new || !full_q[fill_q];
  assign in_fire = in_valid_i && in_ready_o;

  // Read side
  logic out_last;
  logic out_fire;

  assign out_valid_o = full_q[read_q];
  assign out_last = norow_q[read_q] || (field_q == nf_q[read_q]);
  assign out_has_row_o = !norow_q[read_q];
  assign out_final_o = final_q[read_q] && out_last;
  assign out_tab_o = tab_q[read_q];
  assign out_row_o = (REL_ROW_W'(field_q) << shift_q[read_q]) + REL_ROW_W'(group_q[read_q]);
  assign out_fire = out_valid_o && out_ready_i;
  assign empty_o = !open_q && (full_q == '0);

  // bank state
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      full_q  <= '0;
      final_q <= '0;
      norow_q <= '0;
      tab_q   <= '0;
      group_q <= '0;
      nf_q    <= '0;
      eew_q   <= '0;
      shift_q <= '0;
      open_q  <= 1'b0;
      fill_q  <= 1'b0;
      read_q  <= 1'b0;
      field_q <= '0;
    end else begin
      if (in_fire) begin
        if (need_new) begin
          open_q <= 1'b1;
          fill_q <= !fill_q;
          final_q[fill_q] <= 1'b0;
          norow_q[fill_q] <= !use_row;
          tab_q[fill_q] <= in_tab_i;
          group_q[fill_q] <= in_group;
          nf_q[fill_q] <= in_nf_i;
          eew_q[fill_q] <= in_eew_i;
          shift_q[fill_q] <= in_field_shift_i;
        end
        // a bank closes with its last stream row or the final entry
        if (in_final_i || (use_row && (in_pos == POS_W'(in_nf_i)))) begin
          full_q[target] <= 1'b1;
          final_q[target] <= in_final_i;
          open_q <= 1'b0;
        end
      end
      if (out_fire) begin
        if (out_last) begin
          full_q[read_q] <= 1'b0;
          read_q <= !read_q;
          field_q <= '0;
        end else begin
          field_q <= field_q + 1'b1;
        end
      end
    end
  end

  // Bank data needs no reset: bytes of rows that were never written lie outside
  // the range and are masked off at the write
  always_ff @(posedge clk_i) begin
    if (in_fire && use_row) data_q[target][in_pos] <= in_data_i;
  end

  // Read-out controls: shift down by field * EEW bytes, pick by nf and EEW
  assign out_bank_o   = data_q[read_q];
  assign out_amount_o = SEG_SHIFT_W'(field_q) << eew_q[read_q];
  assign out_config_o = {nf_q[read_q], eew_q[read_q]};

endmodule
