// Chaining scoreboard: ev_sb_core at the package sizes behind the unit interfaces
module ev_sb
  import ev_pkg::*;
#(
    // FMA rows count as written from the FMA's read reports (see ev_sb_core)
    parameter logic FMA_FIXED_WR = 1'b0
) (
    input logic clk_i,
    input logic rst_ni,
    ev_sb_if.sb sb,
    ev_prog_if.sb fma_prog,
    ev_prog_if.sb ialu_prog,
    ev_prog_if.sb cvt_prog,
    ev_prog_if.sb fdiv_prog,
    ev_prog_if.sb ld_prog,
    ev_prog_if.sb st_prog,
    ev_prog_if.sb perm_prog,
    ev_prog_if.sb red_prog
);

  // An FMA step writes its row seven cycles after its read report, because the
  // FMA never stalls. We count the row as written two cycles after that
  // report, five cycles before the FMA's own write report. The fastest reader
  // then still reads the bank after the write, and the LSU's v0 copy has the
  // row when the LSU may use it.
  localparam int unsigned FMA_WR_DELAY = 2;

  logic [NUM_SRC-1:0] src_valid;
  logic [NUM_SRC-1:0][ROW_IDX_W-1:0] src_base;
  logic [NUM_SRC-1:0][ROW_LIM_W-1:0] src_rows;
  logic [NUM_SRC-1:0][1:0] src_rate;
  logic [NUM_IDS-1:0][NUM_SRC-1:0][ROW_LIM_W-1:0] src_lim;
  logic [NUM_IDS-1:0][ROW_LIM_W-1:0] dst_lim;

  for (genvar s = 0; s < NUM_SRC; s++) begin : g_src
    assign src_valid[s] = sb.alloc_entry.src[s].valid;
    assign src_base[s]  = sb.alloc_entry.src[s].base;
    assign src_rows[s]  = sb.alloc_entry.src[s].rows;
    assign src_rate[s]  = sb.alloc_entry.src[s].rate;
  end

  ev_sb_core #(
      .NUM_IDS(NUM_IDS),
      .NUM_SRC(NUM_SRC),
      .NUM_ROWS(NUM_ROWS),
      .MAX_STEPS(MAX_STEPS),
      .NUM_PROG(NUM_UNIT_PORTS),
      .FIXED_WR(NUM_UNIT_PORTS'(FMA_FIXED_WR)),
      .FIXED_WR_DELAY(FMA_WR_DELAY)
  ) u_core (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .alloc_valid_i(sb.alloc_valid),
      .alloc_id_i(sb.alloc_id),
      .alloc_dst_valid_i(sb.alloc_entry.dst.valid),
      .alloc_dst_base_i(sb.alloc_entry.dst.base),
      .alloc_dst_rows_i(sb.alloc_entry.dst.rows),
      .alloc_src_valid_i(src_valid),
      .alloc_src_base_i(src_base),
      .alloc_src_rows_i(src_rows),
      .alloc_src_rate_i(src_rate),
      .alloc_steps_i(sb.alloc_entry.steps),
      .free_valid_i(sb.free_valid),
      .free_id_i(sb.free_id),
      .rd_valid_i({
        red_prog.rd_valid,
        perm_prog.rd_valid,
        st_prog.rd_valid,
        ld_prog.rd_valid,
        fdiv_prog.rd_valid,
        cvt_prog.rd_valid,
        ialu_prog.rd_valid,
        fma_prog.rd_valid
      }),
      .rd_id_i({
        red_prog.rd_id,
        perm_prog.rd_id,
        st_prog.rd_id,
        ld_prog.rd_id,
        fdiv_prog.rd_id,
        cvt_prog.rd_id,
        ialu_prog.rd_id,
        fma_prog.rd_id
      }),
      .rd_count_i({
        red_prog.rd_count,
        perm_prog.rd_count,
        st_prog.rd_count,
        ld_prog.rd_count,
        fdiv_prog.rd_count,
        cvt_prog.rd_count,
        ialu_prog.rd_count,
        fma_prog.rd_count
      }),
      .wr_valid_i({
        red_prog.wr_valid,
        perm_prog.wr_valid,
        st_prog.wr_valid,
        ld_prog.wr_valid,
        fdiv_prog.wr_valid,
        cvt_prog.wr_valid,
        ialu_prog.wr_valid,
        fma_prog.wr_valid
      }),
      .wr_id_i({
        red_prog.wr_id,
        perm_prog.wr_id,
        st_prog.wr_id,
        ld_prog.wr_id,
        fdiv_prog.wr_id,
        cvt_prog.wr_id,
        ialu_prog.wr_id,
        fma_prog.wr_id
      }),
      .wr_count_i({
        red_prog.wr_count,
        perm_prog.wr_count,
        st_prog.wr_count,
        ld_prog.wr_count,
        fdiv_prog.wr_count,
        cvt_prog.wr_count,
        ialu_prog.wr_count,
        fma_prog.wr_count
      }),
      .src_lim_o(src_lim),
      .dst_lim_o(dst_lim)
  );

  for (genvar i = 0; i < NUM_IDS; i++) begin : g_lim
    assign sb.src_lim[i] = src_lim[i];
    assign sb.dst_lim[i] = dst_lim[i];
  end

endmodule
