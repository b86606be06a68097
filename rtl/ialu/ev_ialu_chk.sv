// Assertions for ev_ialu: fixed latency, tags, known outputs, vxsat and mask
// sources, and the shared multiplier's per-field products on live data
module ev_ialu_chk
  import ev_pkg::*;
  import ev_ialu_pkg::*;
#(
    parameter int unsigned TAG_W = 1
) (
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic                  in_valid_i,
    input ialu_op_e              in_op_i,
    input logic     [       7:0] in_active_i,
    input logic     [ TAG_W-1:0] in_tag_i,
    input logic                  out_valid_o,
    input logic     [LANE_W-1:0] out_result_o,
    input logic     [       7:0] out_mask_o,
    input logic                  out_vxsat_o,
    input logic     [ TAG_W-1:0] out_tag_o,
    input vsew_e                 mul_width,
    input logic     [LANE_W-1:0] mul_a,
    input logic     [LANE_W-1:0] mul_b,
    input logic                  mul_signed_a,
    input logic                  mul_signed_b,
    input logic     [PROD_W-1:0] mul_prod
);

  localparam int unsigned LATENCY = 4;
  localparam int unsigned MUL_STAGES = 3;

  // Cycles out of reset. A property looks k cycles back only with reset_free[k]
  // set, so that it never reads the junk that flops hold before a reset.
  logic [LATENCY:1] reset_free;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      reset_free <= '0;
    end else begin
      reset_free <= {reset_free[LATENCY-1:1], 1'b1};
    end
  end

  // Pipeline
  a_latency :
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_valid_i |-> ##LATENCY out_valid_o);

  a_no_extra_result :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_valid_o |-> reset_free[LATENCY] && $past(
      in_valid_i, LATENCY
  ));

  a_tag :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      reset_free[LATENCY] && out_valid_o |-> out_tag_o == $past(
      in_tag_i, LATENCY
  ));

  a_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_valid_o |-> !$isunknown(
      {out_result_o, out_mask_o, out_vxsat_o}
  ));

  // Only saturating operations set vxsat, and only for an active slot
  a_vxsat_source :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      reset_free[LATENCY] && out_valid_o && out_vxsat_o |-> $past(
      in_op_i, LATENCY
  ) inside {IALU_SADDU, IALU_SADD, IALU_SSUBU, IALU_SSUB, IALU_SMUL, IALU_NCLIPU, IALU_NCLIP} &&
      $past(
      in_active_i, LATENCY
  ) != '0);

  // Only mask-producing operations drive mask bits
  a_mask_source :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      reset_free[LATENCY] && out_valid_o && out_mask_o != '0 |-> $past(
      in_op_i, LATENCY
  ) inside {IALU_MADC, IALU_MSBC, IALU_MSEQ, IALU_MSNE, IALU_MSLTU, IALU_MSLT, IALU_MSLEU,
            IALU_MSLE, IALU_MSGTU, IALU_MSGT});

  // Every field of the shared multiplier holds its slice product
  function automatic logic [PROD_W-1:0] slice_products(
      vsew_e width, logic [LANE_W-1:0] a, logic [LANE_W-1:0] b, logic signed_a, logic signed_b);
    logic [PROD_W-1:0] prod;
    logic signed [PROD_W+1:0] wide_a;
    logic signed [PROD_W+1:0] wide_b;
    logic signed [PROD_W+1:0] product;
    int unsigned size;
    size = CHUNK_W << width;
    prod = '0;
    for (int unsigned s = 0; s < LANE_W / size; s++) begin
      wide_a = '0;
      wide_b = '0;
      for (int unsigned p = 0; p < PROD_W + 2; p++) begin
        wide_a[p] = (p < size) ? a[s*size+p] : signed_a & a[s*size+size-1];
        wide_b[p] = (p < size) ? b[s*size+p] : signed_b & b[s*size+size-1];
      end
      product = wide_a * wide_b;
      for (int unsigned p = 0; p < 2 * size; p++) prod[2*s*size+p] = product[p];
    end
    return prod;
  endfunction

  vsew_e [MUL_STAGES-1:0]             width_q;
  logic  [MUL_STAGES-1:0][LANE_W-1:0] a_q;
  logic  [MUL_STAGES-1:0][LANE_W-1:0] b_q;
  logic  [MUL_STAGES-1:0]             signed_a_q;
  logic  [MUL_STAGES-1:0]             signed_b_q;
  logic  [    PROD_W-1:0]             expected_prod;

  always_ff @(posedge clk_i) begin
    width_q    <= {width_q[MUL_STAGES-2:0], mul_width};
    a_q        <= {a_q[MUL_STAGES-2:0], mul_a};
    b_q        <= {b_q[MUL_STAGES-2:0], mul_b};
    signed_a_q <= {signed_a_q[MUL_STAGES-2:0], mul_signed_a};
    signed_b_q <= {signed_b_q[MUL_STAGES-2:0], mul_signed_b};
  end

  assign expected_prod = slice_products(
      width_q[MUL_STAGES-1],
      a_q[MUL_STAGES-1],
      b_q[MUL_STAGES-1],
      signed_a_q[MUL_STAGES-1],
      signed_b_q[MUL_STAGES-1]
  );

  // The shadow stages are not reset, so they are read only after MUL_STAGES clean cycles
  a_products :
  assert property (@(posedge clk_i) disable iff (!rst_ni) reset_free[MUL_STAGES] && $past(
      in_valid_i, MUL_STAGES
  ) |-> mul_prod == expected_prod);

endmodule

bind ev_ialu ev_ialu_chk #(
    .TAG_W($bits(tag_t))
) u_ev_ialu_chk (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .in_valid_i  (in_valid_i),
    .in_op_i     (in_op_i),
    .in_active_i (in_active_i),
    .in_tag_i    (in_tag_i),
    .out_valid_o (out_valid_o),
    .out_result_o(out_result_o),
    .out_mask_o  (out_mask_o),
    .out_vxsat_o (out_vxsat_o),
    .out_tag_o   (out_tag_o),
    .mul_width   (width),
    .mul_a       (mul_a),
    .mul_b       (vs1),
    .mul_signed_a(signed_a),
    .mul_signed_b(signed_b),
    .mul_prod    (prod_q4)
);
