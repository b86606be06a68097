// Read-after-write check on the LSU's register reads
module ev_top_raw_chk
  import ev_pkg::*;
(
    input logic              clk_i,
    input logic              rst_ni,
          ev_top_rows_if.chk rows
);

  localparam int unsigned AGE_W = rows.AGE_W;
  localparam int unsigned NUM_WRITES = rows.NUM_WRITES;

  // Youngest LSU reader of every row
  logic [NUM_ROWS-1:0] row_read_q;
  logic [NUM_ROWS-1:0][AGE_W-1:0] reader_age_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      row_read_q   <= '0;
      reader_age_q <= '0;
    end else if (rows.rd_fire &&
                 (!row_read_q[rows.rd_row] || rows.rd_age > reader_age_q[rows.rd_row])) begin
      row_read_q[rows.rd_row]   <= 1'b1;
      reader_age_q[rows.rd_row] <= rows.rd_age;
    end
  end

  // A write of this cycle reaches a read of the same cycle, so only earlier reads count
  logic older_write;

  always_comb begin
    older_write = 1'b0;
    for (int w = 0; w < NUM_WRITES; w++) begin
      if (rows.write_valid[w] && row_read_q[rows.write_row[w]] &&
          rows.write_age[w] < reader_age_q[rows.write_row[w]]) begin
        older_write = 1'b1;
      end
    end
  end

  // No instruction writes a row after a younger instruction's store data or index read of it
  // (read after write)
  a_no_older_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !older_write);

endmodule
