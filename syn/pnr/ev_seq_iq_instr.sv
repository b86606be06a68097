// ev_seq_iq with the sequencer's instruction record, for layout on its own and as a macro of ev_seq
module ev_seq_iq_instr
  import ev_pkg::*;
  import ev_seq_pkg::*;
(
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  logic                                push_valid_i,
    output logic                                push_ready_o,
    input  seq_instr_t                          push_data_i,
    output logic                                pop_valid_o,
    input  logic                                pop_ready_i,
    output seq_instr_t                          pop_data_o,
    output logic       [$clog2(IQ_DEPTH+1)-1:0] count_o
);

  ev_seq_iq #(
      .DEPTH (IQ_DEPTH),
      .data_t(seq_instr_t)
  ) u_iq (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(push_valid_i),
      .push_ready_o(push_ready_o),
      .push_data_i (push_data_i),
      .pop_valid_o (pop_valid_o),
      .pop_ready_i (pop_ready_i),
      .pop_data_o  (pop_data_o),
      .count_o     (count_o)
  );

endmodule
