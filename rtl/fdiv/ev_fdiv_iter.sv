// Radix-4 digit recurrence of one slice, shared by divide and square root.
// Every step forms the shifted partial remainder and subtracts the three
// nonzero digit multiples in parallel, then keeps the largest digit whose
// remainder stays non-negative. Divide brings in two dividend bits per step,
// square root four radicand bits, and the square root multiples come from the
// root formed so far.
module ev_fdiv_iter #(
    parameter int unsigned WIDTH = 64
) (
    input  logic             clk_i,
    input  logic             load_i,
    input  logic             step_i,
    input  logic             sqrt_i,
    input  logic [WIDTH-1:0] rem_i,
    input  logic [WIDTH-1:0] stream_i,
    input  logic [WIDTH-1:0] divisor_i,
    input  logic [WIDTH-1:0] quot_i,
    output logic [WIDTH-1:0] quot_o,
    output logic [WIDTH-1:0] rem_o
);

  // Shifted remainder and the multiples fit in two bits over the slice width
  localparam int unsigned CAND_W = WIDTH + 2;

  logic [ WIDTH-1:0] rem_q;
  logic [ WIDTH-1:0] stream_q;
  logic [ WIDTH-1:0] divisor_q;
  logic [ WIDTH-1:0] quot_q;

  // Shifted remainder
  logic [CAND_W-1:0] shifted;
  logic [CAND_W-1:0] shifted_root;

  assign shifted_root = CAND_W'({rem_q, stream_q[WIDTH-1-:4]});
  assign shifted = sqrt_i ? shifted_root : {rem_q, stream_q[WIDTH-1-:2]};

  // Digit multiples, the one for digit 3 as two terms
  logic [CAND_W-1:0] mult_one;
  logic [CAND_W-1:0] mult_two;
  logic [CAND_W-1:0] mult_three_a;
  logic [CAND_W-1:0] mult_three_b;
  logic [CAND_W-1:0] root_one;
  logic [CAND_W-1:0] root_two;
  logic [CAND_W-1:0] root_three;

  // The root stays two bits short of the slice, so the top bits drop off
  assign root_one   = CAND_W'({quot_q, 3'b001});
  assign root_two   = CAND_W'({quot_q, 4'b0100});
  assign root_three = CAND_W'({quot_q, 4'b1000});

  always_comb begin
    if (sqrt_i) begin
      mult_one     = root_one;
      mult_two     = root_two;
      mult_three_a = root_three;
      mult_three_b = root_one;
    end else begin
      mult_one     = {2'b00, divisor_q};
      mult_two     = {1'b0, divisor_q, 1'b0};
      mult_three_a = {1'b0, divisor_q, 1'b0};
      mult_three_b = {2'b00, divisor_q};
    end
  end

  // Trial remainders, the top bit is the sign
  logic [CAND_W:0] trial_one;
  logic [CAND_W:0] trial_two;
  logic [CAND_W:0] trial_three;

  assign trial_one   = {1'b0, shifted} - {1'b0, mult_one};
  assign trial_two   = {1'b0, shifted} - {1'b0, mult_two};
  assign trial_three = {1'b0, shifted} - {1'b0, mult_three_a} - {1'b0, mult_three_b};

  // Digit selection
  logic [1:0] digit;
  logic [WIDTH-1:0] rem_next;

  always_comb begin
    if (!trial_three[CAND_W]) begin
      digit    = 2'd3;
      rem_next = trial_three[WIDTH-1:0];
    end else if (!trial_two[CAND_W]) begin
      digit    = 2'd2;
      rem_next = trial_two[WIDTH-1:0];
    end else if (!trial_one[CAND_W]) begin
      digit    = 2'd1;
      rem_next = trial_one[WIDTH-1:0];
    end else begin
      digit    = 2'd0;
      rem_next = shifted[WIDTH-1:0];
    end
  end

  // State
  always_ff @(posedge clk_i) begin
    if (load_i) begin
      rem_q     <= rem_i;
      stream_q  <= stream_i;
      divisor_q <= divisor_i;
      quot_q    <= quot_i;
    end else if (step_i) begin
      rem_q    <= rem_next;
      stream_q <= sqrt_i ? {stream_q[WIDTH-5:0], 4'b0} : {stream_q[WIDTH-3:0], 2'b0};
      quot_q   <= {quot_q[WIDTH-3:0], digit};
    end
  end

  assign quot_o = quot_q;
  assign rem_o  = rem_q;

endmodule
