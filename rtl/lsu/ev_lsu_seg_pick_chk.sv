// Elaboration check of the segment read-out network: every source byte lies in the bank
module ev_lsu_seg_pick_chk
  import ev_pkg::*;
  import ev_lsu_pkg::*;
();

  localparam int unsigned BANK_BYTES = SEG_BANK_ROWS * ROW_BYTES;
  localparam int unsigned FIELDS = 8;
  localparam int unsigned EEWS = 4;

  // Highest bank byte that the network names, over every output byte, nf, EEW and field.
  // It comes to 8 * ROW_BYTES - 1, so the range guard of ev_lsu_seg_pick always passes and
  // its else arm is listed as unreachable in the coverage exclusions.
  function automatic int unsigned top_source();
    int unsigned top;
    int unsigned unit_bytes;
    int unsigned src;
    top = 0;
    for (int b = 0; b < ROW_BYTES; b++) begin
      for (int n = 0; n < FIELDS; n++) begin
        for (int e = 0; e < EEWS; e++) begin
          for (int f = 0; f <= n; f++) begin
            unit_bytes = 1 << e;
            src = ((b / unit_bytes) * (n + 1) + f) * unit_bytes + (b % unit_bytes);
            if (src > top) top = src;
          end
        end
      end
    end
    return top;
  endfunction

  localparam int unsigned TOP_SOURCE = top_source();

  if (TOP_SOURCE >= BANK_BYTES) begin : g_source_range
    $fatal(1, "segment read-out names bank byte %0d of a %0d-byte bank", TOP_SOURCE, BANK_BYTES);
  end

endmodule

bind ev_lsu_seg_pick ev_lsu_seg_pick_chk u_ev_lsu_seg_pick_chk ();
