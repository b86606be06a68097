// One 64-bit word of the integer and min/max reduction datapath: the element
// operation of the reduction on every element of the word at one width. FP
// maximum and minimum treat a NaN as missing and give the canonical NaN when
// both inputs are NaNs, and order -0 below +0.
module ev_red_alu
  import ev_pkg::*;
(
    input  red_op_e              op_i,
    input  logic    [       1:0] esize_i,
    input  logic    [LANE_W-1:0] a_i,
    input  logic    [LANE_W-1:0] b_i,
    output logic    [LANE_W-1:0] y_o
);

  logic [3:0][LANE_W-1:0] y_width;

  for (genvar f = 0; f < 4; f++) begin : g_width
    localparam int unsigned W = 8 << f;
    localparam int unsigned EXPW = (f == 2) ? 8 : (f == 3) ? 11 : 5;
    localparam logic [W-1:0] SIGN = W'(1) << (W - 1);
    localparam logic [W-1:0] QNAN = (f == 1) ? W'(16'h7e00) : (f == 2) ? W'(32'h7fc0_0000) :
        W'(64'h7ff8_0000_0000_0000);

    for (genvar k = 0; k < LANE_W / W; k++) begin : g_elem
      logic [W-1:0] ea;
      logic [W-1:0] eb;
      logic [W-1:0] ey;
      logic a_nan;
      logic b_nan;
      logic [W-1:0] key_a;
      logic [W-1:0] key_b;
      logic a_above;

      assign ea = a_i[k*W+:W];
      assign eb = b_i[k*W+:W];

      // NaN tests and order keys of the FP forms
      if (f > 0) begin : g_fp
        assign a_nan = (ea[W-2-:EXPW] == '1) && (ea[W-EXPW-2:0] != '0);
        assign b_nan = (eb[W-2-:EXPW] == '1) && (eb[W-EXPW-2:0] != '0);
      end else begin : g_int
        assign a_nan = 1'b0;
        assign b_nan = 1'b0;
      end
      assign key_a   = ea[W-1] ? ~ea : (ea | SIGN);
      assign key_b   = eb[W-1] ? ~eb : (eb | SIGN);
      assign a_above = key_a > key_b;

      always_comb begin
        unique case (op_i)
          RED_AND:  ey = ea & eb;
          RED_OR:   ey = ea | eb;
          RED_XOR:  ey = ea ^ eb;
          RED_MAXU: ey = (ea > eb) ? ea : eb;
          RED_MINU: ey = (ea < eb) ? ea : eb;
          RED_MAX:  ey = ($signed(ea) > $signed(eb)) ? ea : eb;
          RED_MIN:  ey = ($signed(ea) < $signed(eb)) ? ea : eb;
          RED_FMAX, RED_FMIN: begin
            if (a_nan && b_nan) ey = QNAN;
            else if (a_nan) ey = eb;
            else if (b_nan) ey = ea;
            else if (op_i == RED_FMAX) ey = a_above ? ea : eb;
            else ey = a_above ? eb : ea;
          end
          default:  ey = ea + eb;
        endcase
      end

      assign y_width[f][k*W+:W] = ey;
    end
  end

  assign y_o = y_width[esize_i];

endmodule
