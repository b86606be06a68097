// Integer and FP min/max reductions. Every vs2 row is merged into a 512-bit
// accumulator of elements as it arrives, with inactive elements replaced by the
// neutral element, so the order of the rows does not matter. After the last
// row the accumulator is folded in halves down to one element, and vs1[0] is
// merged last.
module ev_red_int
  import ev_pkg::*;
  import ev_red_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        begin_i,
    input  red_op_e                     op_i,
    input  vsew_e                       sew_i,
    input  logic                        widen_i,
    input  logic                        row_valid_i,
    input  logic    [        ROW_W-1:0] row_data_i,
    input  logic    [MAX_ROW_ELEMS-1:0] row_active_i,
    input  logic                        start_i,
    input  logic    [       LANE_W-1:0] scalar_i,
    output logic                        result_valid_o,
    output logic    [       LANE_W-1:0] result_o,
    output logic    [     FFLAGS_W-1:0] fflags_o
);

  typedef enum logic [1:0] {
    INT_ACC    = 2'd0,
    INT_FOLD   = 2'd1,
    INT_SCALAR = 2'd2,
    INT_DONE   = 2'd3
  } int_state_e;

  localparam int unsigned ACC_BYTES = ACC_W / 8;

  int_state_e state_q;
  logic [2:0] fold_q;
  logic [ACC_WORDS-1:0][LANE_W-1:0] acc_q;
  logic any_active_q;
  logic snan_q;

  vsew_e esize;
  logic [LANE_W-1:0] ident;
  logic fp_minmax;

  assign esize = widen_i ? vsew_e'(sew_i + 3'd1) : sew_i;
  assign ident = identity_word(op_i, esize);
  assign fp_minmax = op_i == RED_FMAX || op_i == RED_FMIN;

  // Row elements at the result width
  logic [ACC_W-1:0] widened;
  logic [ACC_W-1:0] value_vec;
  logic [ACC_BYTES-1:0] keep;
  logic [ACC_W-1:0] masked;
  logic signed_ext;

  assign signed_ext = op_i == RED_SUM;

  always_comb begin
    widened = '0;
    unique case (sew_i)
      SEW_8: begin
        for (int j = 0; j < 32; j++) begin
          widened[j*16+:16] = {{8{signed_ext & row_data_i[j*8+7]}}, row_data_i[j*8+:8]};
        end
      end
      SEW_16: begin
        for (int j = 0; j < 16; j++) begin
          widened[j*32+:32] = {{16{signed_ext & row_data_i[j*16+15]}}, row_data_i[j*16+:16]};
        end
      end
      default: begin
        for (int j = 0; j < 8; j++) begin
          widened[j*64+:64] = {{32{signed_ext & row_data_i[j*32+31]}}, row_data_i[j*32+:32]};
        end
      end
    endcase

    value_vec = widen_i ? widened : {{ROW_W / LANE_W{ident}}, row_data_i};

    for (int b = 0; b < ACC_BYTES; b++) begin
      keep[b] = ((b >> esize) < MAX_ROW_ELEMS) ? row_active_i[(b>>esize)%MAX_ROW_ELEMS] : 1'b0;
    end
    for (int b = 0; b < ACC_BYTES; b++) begin
      masked[b*8+:8] = keep[b] ? value_vec[b*8+:8] : ident[(b%LANE_BYTES)*8+:8];
    end
  end

  // Signaling NaNs among the active elements
  logic row_snan;

  always_comb begin
    row_snan = 1'b0;
    unique case (sew_i)
      SEW_16: begin
        for (int j = 0; j < 16; j++) begin
          if (row_active_i[j] && row_data_i[j*16+10+:5] == '1 && row_data_i[j*16+9] == 1'b0 &&
              row_data_i[j*16+:9] != '0) begin
            row_snan = 1'b1;
          end
        end
      end
      SEW_32: begin
        for (int j = 0; j < 8; j++) begin
          if (row_active_i[j] && row_data_i[j*32+23+:8] == '1 && row_data_i[j*32+22] == 1'b0 &&
              row_data_i[j*32+:22] != '0) begin
            row_snan = 1'b1;
          end
        end
      end
      SEW_64: begin
        for (int j = 0; j < 4; j++) begin
          if (row_active_i[j] && row_data_i[j*64+52+:11] == '1 && row_data_i[j*64+51] == 1'b0 &&
              row_data_i[j*64+:51] != '0) begin
            row_snan = 1'b1;
          end
        end
      end
      default: ;
    endcase
  end

  logic scalar_snan;

  always_comb begin
    unique case (esize)
      SEW_16:  scalar_snan = scalar_i[14:10] == '1 && !scalar_i[9] && scalar_i[8:0] != '0;
      SEW_32:  scalar_snan = scalar_i[30:23] == '1 && !scalar_i[22] && scalar_i[21:0] != '0;
      default: scalar_snan = scalar_i[62:52] == '1 && !scalar_i[51] && scalar_i[50:0] != '0;
    endcase
  end

  // Second operand: a row, the upper part of the accumulator or vs1[0]
  logic [ACC_W-1:0] acc_flat;
  logic [ACC_W-1:0] folded;
  logic [ACC_WORDS-1:0][LANE_W-1:0] operand;
  logic [ACC_WORDS-1:0][LANE_W-1:0] merged;

  assign acc_flat = acc_q;
  assign folded   = acc_flat >> ((ACC_W / 2) >> fold_q);

  always_comb begin
    unique case (state_q)
      INT_FOLD: operand = folded;
      INT_SCALAR: operand = {{ACC_WORDS - 1{ident}}, scalar_i};
      default: operand = masked;
    endcase
  end

  for (genvar w = 0; w < ACC_WORDS; w++) begin : g_alu
    ev_red_alu u_alu (
        .op_i   (op_i),
        .esize_i(esize[1:0]),
        .a_i    (acc_q[w]),
        .b_i    (operand[w]),
        .y_o    (merged[w])
    );
  end

  // Folds from 512 bits down to one element
  logic [2:0] fold_last;

  assign fold_last = 3'd5 - 3'(esize);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      state_q <= INT_ACC;
      fold_q <= '0;
      acc_q <= '0;
      any_active_q <= 1'b0;
      snan_q <= 1'b0;
    end else begin
      unique case (state_q)
        INT_ACC: begin
          if (begin_i) begin
            acc_q <= {ACC_WORDS{ident}};
            any_active_q <= 1'b0;
            snan_q <= 1'b0;
          end else if (row_valid_i) begin
            acc_q <= merged;
            any_active_q <= any_active_q | (row_active_i != '0);
            snan_q <= snan_q | row_snan;
          end
          if (start_i) begin
            state_q <= INT_FOLD;
            fold_q  <= '0;
          end
        end
        INT_FOLD: begin
          acc_q  <= merged;
          fold_q <= fold_q + 3'd1;
          if (fold_q == fold_last) state_q <= INT_SCALAR;
        end
        INT_SCALAR: begin
          acc_q[0] <= merged[0];
          state_q  <= INT_DONE;
        end
        default: state_q <= INT_ACC;
      endcase
    end
  end

  // With no active element vd[0] is vs1[0] as it is, a NaN included
  assign result_valid_o = state_q == INT_DONE;
  assign result_o = any_active_q ? acc_q[0] : scalar_i;

  always_comb begin
    fflags_o = '0;
    fflags_o[FLAG_NV] = fp_minmax && any_active_q && (snan_q || scalar_snan);
  end

endmodule
