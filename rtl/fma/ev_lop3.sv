// Three-operand leading-one pre-encoding for A + B - C with its correction
// pre-encoding. The digit classes N, Z, O, T (-1, 0, 1, 2) follow "Algorithmic
// Design and Implementation of A Three-Operand Leading-one Prediction
// Error-Correcting Code Module", section 2. The positive rule set of that
// section misses strings whose leading nonzero digit is -1 (such as -1 2 1),
// so we derive both forms another way: every digit of 1 or 2 moves a transfer
// into the next column up, which leaves a digit string e in {-1, 0, 1} with
// the same value, and the mark goes on the end of its leading run. The sign
// digits of e are the correction pre-encoding: the mark is one column high
// exactly when the first nonzero digit below it has the wrong sign, which
// matches the z^k p z^m n and z^k n z^m p strings of section 3.1.
module ev_lop3 #(
    parameter int unsigned WIDTH = 16
) (
    input  logic [WIDTH-1:0] a_i,
    input  logic [WIDTH-1:0] b_i,
    input  logic [WIDTH-1:0] c_i,
    input  logic [WIDTH-1:0] seg_lsb_i,
    output logic [WIDTH-1:0] pos_o,
    output logic [WIDTH-1:0] neg_o,
    output logic [WIDTH-1:0] plus_o,
    output logic [WIDTH-1:0] minus_o
);

  // Digit classes
  logic [WIDTH-1:0] digit_n;
  logic [WIDTH-1:0] digit_o;
  logic [WIDTH-1:0] digit_t;
  // The transfer out of the top column is zero when A and B have a zero
  // top bit, which every caller guarantees
  // verilator lint_off UNUSEDSIGNAL
  logic [WIDTH-1:0] transfer;
  // verilator lint_on UNUSEDSIGNAL
  logic [WIDTH-1:0] odd;

  assign digit_n  = ~a_i & ~b_i & c_i;
  assign digit_t  = a_i & b_i & ~c_i;
  assign digit_o  = ((a_i ^ b_i) & ~c_i) | (a_i & b_i & c_i);
  assign transfer = digit_o | digit_t;
  assign odd      = digit_n | digit_o;

  // Recoded digits, cut at every segment boundary
  logic [WIDTH-1:0] transfer_in;
  logic [WIDTH-1:0] nonzero;
  logic [WIDTH-1:0] plus_below;
  logic [WIDTH-1:0] minus_below;

  assign transfer_in = {transfer[WIDTH-2:0], 1'b0} & ~seg_lsb_i;
  assign plus_o      = transfer_in & ~odd;
  assign minus_o     = ~transfer_in & odd;
  assign nonzero     = transfer_in ^ odd;
  assign plus_below  = {plus_o[WIDTH-2:0], 1'b0} & ~seg_lsb_i;
  assign minus_below = {minus_o[WIDTH-2:0], 1'b0} & ~seg_lsb_i;

  // Leading-one strings
  assign pos_o       = nonzero & ~minus_below;
  assign neg_o       = nonzero & ~plus_below;

endmodule
