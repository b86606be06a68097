// Lane integer unit: add, logic, shifts, compares, carries, merge, extension,
// widening and narrowing, multiply and multiply-add, and fixed point under
// vxrm. Every operation takes exactly four cycles and the unit never stalls.
// The multiply path (three stages of shared SIMD multiplier, then the add of
// the multiply-adds and the vsmul rounding) runs beside a three-stage ALU
// path, and stage 4 picks one of them.
module ev_ialu
  import ev_pkg::*;
  import ev_ialu_pkg::*;
#(
    parameter type tag_t = logic
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  in_valid_i,
    input  ialu_op_e              in_op_i,
    input  vsew_e                 in_sew_i,
    input  logic                  in_widen_i,
    input  logic                  in_vs2_wide_i,
    input  logic                  in_narrow_i,
    input  logic     [       1:0] in_ext_i,
    input  logic                  in_vm_i,
    input  logic     [       1:0] in_vxrm_i,
    input  logic     [LANE_W-1:0] in_vs1_i,
    input  logic     [WIDE_W-1:0] in_vs2_i,
    input  logic     [LANE_W-1:0] in_vd_i,
    input  logic     [       7:0] in_active_i,
    input  logic     [       7:0] in_v0_i,
    input  tag_t                  in_tag_i,
    output logic                  out_valid_o,
    output logic     [LANE_W-1:0] out_result_o,
    output logic     [       7:0] out_mask_o,
    output logic                  out_vxsat_o,
    output tag_t                  out_tag_o
);

  localparam int unsigned LATENCY = 4;

  // Valid and tag pipeline
  logic [LATENCY-1:0] valid_q;
  tag_t [LATENCY-1:0] tag_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[LATENCY-2:0], in_valid_i};
    end
  end

  always_ff @(posedge clk_i) tag_q <= {tag_q[LATENCY-2:0], in_tag_i};

  assign out_valid_o = valid_q[LATENCY-1];
  assign out_tag_o   = tag_q[LATENCY-1];

  // Decode
  ialu_kind_e kind;
  logic signed_vs1;
  logic signed_vs2;
  logic signed_a;
  logic signed_b;
  logic negate;
  logic madd_form;

  always_comb begin
    kind       = KIND_ADD;
    signed_vs1 = 1'b0;
    signed_vs2 = 1'b0;
    signed_a   = 1'b0;
    signed_b   = 1'b0;
    negate     = 1'b0;
    madd_form  = 1'b0;
    case (in_op_i)
      IALU_AND, IALU_OR, IALU_XOR: kind = KIND_LOGIC;
      IALU_SLL: kind = KIND_SLL;
      IALU_SRL, IALU_SRA: kind = KIND_SHR;
      IALU_MINU, IALU_MIN, IALU_MAXU, IALU_MAX: kind = KIND_MINMAX;
      IALU_MERGE, IALU_MV: kind = KIND_MOVE;
      IALU_MADC, IALU_MSBC, IALU_MSEQ, IALU_MSNE, IALU_MSLTU, IALU_MSLT, IALU_MSLEU, IALU_MSLE,
      IALU_MSGTU, IALU_MSGT:
      kind = KIND_MASK;
      IALU_ZEXT, IALU_SEXT: kind = KIND_EXT;
      IALU_WADD, IALU_WSUB: begin
        signed_vs1 = 1'b1;
        signed_vs2 = 1'b1;
      end
      IALU_NSRL, IALU_NSRA, IALU_NCLIPU, IALU_NCLIP: kind = KIND_NARROW;
      IALU_SADDU, IALU_SADD, IALU_SSUBU, IALU_SSUB: kind = KIND_SAT;
      IALU_AADDU, IALU_AADD, IALU_ASUBU, IALU_ASUB: kind = KIND_AVG;
      IALU_SSRL, IALU_SSRA: kind = KIND_SSR;
      IALU_MUL, IALU_MULHU, IALU_MACC, IALU_WMULU, IALU_WMACCU: kind = KIND_MUL;
      IALU_MULH, IALU_SMUL: begin
        kind     = KIND_MUL;
        signed_a = 1'b1;
        signed_b = 1'b1;
      end
      IALU_MULHSU: begin
        kind     = KIND_MUL;
        signed_a = 1'b1;
      end
      IALU_NMSAC: begin
        kind   = KIND_MUL;
        negate = 1'b1;
      end
      IALU_MADD: begin
        kind      = KIND_MUL;
        madd_form = 1'b1;
      end
      IALU_NMSUB: begin
        kind      = KIND_MUL;
        madd_form = 1'b1;
        negate    = 1'b1;
      end
      IALU_WMUL, IALU_WMACC: begin
        kind       = KIND_MUL;
        signed_vs1 = 1'b1;
        signed_vs2 = 1'b1;
      end
      IALU_WMULSU, IALU_WMACCUS: begin
        kind       = KIND_MUL;
        signed_vs2 = 1'b1;
      end
      IALU_WMACCSU: begin
        kind       = KIND_MUL;
        signed_vs1 = 1'b1;
      end
      default: ;
    endcase
  end

  // Operands at the working width; narrow widening sources are extended
  vsew_e width;
  logic [LANE_W-1:0] vs1;
  logic [LANE_W-1:0] vs2;

  assign width = in_widen_i ? wider(in_sew_i) : in_sew_i;
  assign vs1 = in_widen_i ? extend(in_vs1_i, width, in_sew_i, signed_vs1) : in_vs1_i;
  assign vs2 = (in_widen_i && !in_vs2_wide_i) ? extend(
      in_vs2_i[LANE_W-1:0], width, in_sew_i, signed_vs2
  ) : in_vs2_i[LANE_W-1:0];

  // Non-multiply path
  logic [LANE_W-1:0] alu_result_q4;
  logic [MAX_SLOTS-1:0] alu_mask_q4;
  logic [MAX_SLOTS-1:0] alu_sat_q4;

  ev_ialu_alu u_alu (
      .clk_i   (clk_i),
      .kind_i  (kind),
      .op_i    (in_op_i),
      .width_i (width),
      .narrow_i(in_narrow_i),
      .ext_i   (in_ext_i),
      .vm_i    (in_vm_i),
      .vxrm_i  (in_vxrm_i),
      .a_i     (vs2),
      .b_i     (vs1),
      .wide_i  (in_vs2_i),
      .v0_i    (in_v0_i),
      .result_o(alu_result_q4),
      .mask_o  (alu_mask_q4),
      .sat_o   (alu_sat_q4)
  );

  // Multiply path: vmadd and vnmsub multiply vd and add vs2
  logic [LANE_W-1:0] mul_a;
  logic [PROD_W-1:0] prod_q4;

  assign mul_a = madd_form ? in_vd_i : vs2;

  ev_ialu_mul u_mul (
      .clk_i     (clk_i),
      .width_i   (width),
      .a_i       (mul_a),
      .b_i       (vs1),
      .signed_a_i(signed_a),
      .signed_b_i(signed_b),
      .prod_o    (prod_q4)
  );

  ialu_kind_e [LATENCY-1:1] kind_q;
  ialu_op_e [LATENCY-1:1] op_q;
  vsew_e [LATENCY-1:1] width_q;
  logic [LATENCY-1:1] negate_q;
  logic [LATENCY-1:1][1:0] vxrm_q;
  logic [LATENCY-1:1][LANE_W-1:0] addend_q;
  logic [LATENCY-1:1][MAX_SLOTS-1:0] active_q;

  always_ff @(posedge clk_i) begin
    kind_q   <= {kind_q[LATENCY-2:1], kind};
    op_q     <= {op_q[LATENCY-2:1], in_op_i};
    width_q  <= {width_q[LATENCY-2:1], width};
    negate_q <= {negate_q[LATENCY-2:1], negate};
    vxrm_q   <= {vxrm_q[LATENCY-2:1], in_vxrm_i};
    addend_q <= {addend_q[LATENCY-2:1], madd_form ? vs2 : in_vd_i};
    active_q <= {active_q[LATENCY-2:1], in_active_i};
  end

  // Stage 4: product halves and the vsmul window per slot
  vsew_e width_q4;
  logic [LANE_W-1:0] prod_low;
  logic [LANE_W-1:0] prod_high;
  logic [LANE_W-1:0] scaled;
  logic [MAX_SLOTS-1:0] scaled_top;
  logic [MAX_SLOTS-1:0] scaled_round;
  logic [MAX_SLOTS-1:0] scaled_sticky;

  assign width_q4 = width_q[LATENCY-1];

  always_comb begin
    prod_low      = '0;
    prod_high     = '0;
    scaled        = '0;
    scaled_top    = '0;
    scaled_round  = '0;
    scaled_sticky = '0;
    for (int unsigned w = 0; w < 4; w++) begin
      if (width_q4 == vsew_e'(w)) begin
        for (int unsigned k = 0; k < (MAX_SLOTS >> w); k++) begin
          for (int unsigned p = 0; p < (CHUNK_W << w); p++) begin
            prod_low[k*(CHUNK_W<<w)+p]  = prod_q4[2*k*(CHUNK_W<<w)+p];
            prod_high[k*(CHUNK_W<<w)+p] = prod_q4[(2*k+1)*(CHUNK_W<<w)+p];
            scaled[k*(CHUNK_W<<w)+p]    = prod_q4[(2*k+1)*(CHUNK_W<<w)-1+p];
            if (p + 2 < (CHUNK_W << w)) begin
              scaled_sticky[k] = scaled_sticky[k] | prod_q4[2*k*(CHUNK_W<<w)+p];
            end
          end
          scaled_top[k]   = prod_q4[(2*k+2)*(CHUNK_W<<w)-1];
          scaled_round[k] = prod_q4[(2*k+1)*(CHUNK_W<<w)-2];
        end
      end
    end
  end

  // vsmul rounds the product shifted right by w-1
  logic [MAX_SLOTS-1:0] scaled_lsb;
  logic [MAX_SLOTS-1:0] scaled_up;

  assign scaled_lsb = slot_lsbs(scaled, width_q4);

  always_comb begin
    for (int unsigned k = 0; k < MAX_SLOTS; k++) begin
      case (vxrm_q[LATENCY-1])
        2'd0: scaled_up[k] = scaled_round[k];
        2'd1: scaled_up[k] = scaled_round[k] & (scaled_sticky[k] | scaled_lsb[k]);
        2'd2: scaled_up[k] = 1'b0;
        default: scaled_up[k] = ~scaled_lsb[k] & (scaled_round[k] | scaled_sticky[k]);
      endcase
    end
  end

  // One adder for the multiply-adds and the vsmul increment
  logic smul;
  logic [LANE_W-1:0] acc_a;
  logic [LANE_W-1:0] acc_b;
  logic [MAX_SLOTS-1:0] acc_cin;
  logic [LANE_W-1:0] acc_sum;
  logic [MAX_SLOTS-1:0] acc_cout;

  assign smul    = op_q[LATENCY-1] == IALU_SMUL;
  assign acc_a   = smul ? scaled : addend_q[LATENCY-1];
  assign acc_b   = smul ? '0 : prod_low ^ {LANE_W{negate_q[LATENCY-1]}};
  assign acc_cin = smul ? scaled_up : {MAX_SLOTS{negate_q[LATENCY-1]}};

  ev_ialu_add #(
      .WIDTH(LANE_W)
  ) u_acc (
      .a_i    (acc_a),
      .b_i    (acc_b),
      .start_i(slot_starts(width_q4)),
      .cin_i  (slots_to_chunks(acc_cin, width_q4)),
      .sum_o  (acc_sum),
      .cout_o (acc_cout)
  );

  // The rounded value has w+1 bits and saturates when its top two differ
  logic [MAX_SLOTS-1:0] scaled_sign;
  logic [MAX_SLOTS-1:0] scaled_over;
  logic [LANE_W-1:0] over_bits;
  logic [LANE_W-1:0] scaled_sat;

  assign scaled_sign = scaled_top ^ chunks_to_slots(acc_cout, width_q4);
  assign scaled_over = (scaled_sign ^ slot_signs(acc_sum, width_q4)) & slot_present(width_q4);
  assign over_bits = slots_to_bits(scaled_over, width_q4);
  assign scaled_sat = (over_bits & (slot_tops(
      width_q4
  ) ^ ~slots_to_bits(
      scaled_sign, width_q4
  ))) | (~over_bits & acc_sum);

  logic [LANE_W-1:0] mul_result;

  always_comb begin
    case (op_q[LATENCY-1])
      IALU_MULH, IALU_MULHU, IALU_MULHSU: mul_result = prod_high;
      IALU_MUL, IALU_WMUL, IALU_WMULU, IALU_WMULSU: mul_result = prod_low;
      IALU_SMUL: mul_result = scaled_sat;
      default: mul_result = acc_sum;
    endcase
  end

  // Output registers
  always_ff @(posedge clk_i) begin
    if (kind_q[LATENCY-1] == KIND_MUL) begin
      out_result_o <= mul_result;
      out_vxsat_o  <= smul && |(scaled_over & active_q[LATENCY-1]);
    end else begin
      out_result_o <= alu_result_q4;
      out_vxsat_o  <= |(alu_sat_q4 & active_q[LATENCY-1]);
    end
    out_mask_o <= (kind_q[LATENCY-1] == KIND_MASK) ? alu_mask_q4 : '0;
  end

endmodule
