// Progress and completion of one lane unit, registered. A result that writes no
// row (the mask bits of a compare) is reported done with last low.
module ev_lane_report
  import ev_pkg::*;
  import ev_lane_pkg::*;
(
    input logic                            clk_i,
    input logic                            rst_ni,
    input logic                            rd_valid_i,
    input logic           [      ID_W-1:0] rd_id_i,
    input logic           [STEP_CNT_W-1:0] rd_count_i,
    input logic                            wr_valid_i,
    input logic                            done_valid_i,
    input unit_wr_t                        result_i,
          ev_prog_if.unit                  prog,
          ev_done_if.unit                  done
);

  // The row and data went to the bank
  logic unused_result;
  assign unused_result = ^{result_i.row, result_i.data, result_i.be};

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      prog.rd_valid <= 1'b0;
      prog.wr_valid <= 1'b0;
      done.valid <= 1'b0;
    end else begin
      prog.rd_valid <= rd_valid_i;
      prog.wr_valid <= wr_valid_i;
      done.valid <= done_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd_valid_i) begin
      prog.rd_id <= rd_id_i;
      prog.rd_count <= rd_count_i;
    end
    if (wr_valid_i) begin
      prog.wr_id <= result_i.id;
      prog.wr_count <= STEP_CNT_W'(result_i.step) + 1'b1;
    end
    if (done_valid_i) begin
      done.id <= result_i.id;
      done.last <= result_i.last & wr_valid_i;
      done.fflags <= result_i.fflags;
      done.vxsat <= result_i.vxsat;
    end
  end

endmodule
