// Earliest output of a neighbouring block after its clock edge: a flop behind
// the root and one leaf buffer of its clock tree, driving the port buffer
module ev_pnr_neighbour (
    input  clk_i,
    input  d_i,
    output q_o
);

  wire root_clk;
  wire leaf_clk;
  wire q_n;

  BUFx2_ASAP7_75t_R u_root (
      .A(clk_i),
      .Y(root_clk)
  );

  BUFx2_ASAP7_75t_R u_leaf (
      .A(root_clk),
      .Y(leaf_clk)
  );

  DFFHQNx1_ASAP7_75t_R u_flop (
      .CLK(leaf_clk),
      .D  (d_i),
      .QN (q_n)
  );

  BUFx2_ASAP7_75t_R u_port (
      .A(q_n),
      .Y(q_o)
  );

endmodule
