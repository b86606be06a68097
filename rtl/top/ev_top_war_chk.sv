// Write-after-read check on the LSU's register reads
module ev_top_war_chk
  import ev_pkg::*;
(
    input logic              clk_i,
    input logic              rst_ni,
          ev_top_rows_if.chk rows
);

  localparam int unsigned AGE_W = rows.AGE_W;
  localparam int unsigned NUM_WRITES = rows.NUM_WRITES;

  // Newest writer of every row
  logic [NUM_ROWS-1:0] row_written_q;
  logic [NUM_ROWS-1:0][AGE_W-1:0] row_age_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      row_written_q <= '0;
      row_age_q <= '0;
    end else begin
      for (int w = 0; w < NUM_WRITES; w++) begin
        if (rows.write_valid[w]) begin
          row_written_q[rows.write_row[w]] <= 1'b1;
          row_age_q[rows.write_row[w]] <= rows.write_age[w];
        end
      end
    end
  end

  // A read sees the writes of its own cycle, so they count as well
  logic younger_write;

  always_comb begin
    younger_write = row_written_q[rows.rd_row] && (row_age_q[rows.rd_row] > rows.rd_age);
    for (int w = 0; w < NUM_WRITES; w++) begin
      if (rows.write_valid[w] && rows.write_row[w] == rows.rd_row &&
          rows.write_age[w] > rows.rd_age) begin
        younger_write = 1'b1;
      end
    end
  end

  // A store data or index read never takes a row that a younger instruction
  // has already written (write after read)
  a_no_younger_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rows.rd_fire |-> !younger_write);

endmodule
