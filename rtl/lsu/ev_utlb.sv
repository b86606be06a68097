// Micro-TLB of the page checker. Sixteen fully associative entries hold 4 KiB,
// 2 MiB and 1 GiB pages with their read and write permission. Every lookup
// port compares its virtual page number with all entries in one cycle. A fill
// either replaces a given entry (a permission upgrade of a hit) or takes the
// first invalid entry, else the next entry in round-robin order.
module ev_utlb
  import ev_pkg::*;
#(
    parameter  int unsigned PORTS = 2,
    localparam int unsigned IDX_W = $clog2(UTLB_ENTRIES)
) (
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  logic [   PORTS-1:0][   VPN_W-1:0] lookup_vpn_i,
    output logic [   PORTS-1:0]               hit_o,
    output logic [   PORTS-1:0][   IDX_W-1:0] hit_idx_o,
    output logic [   PORTS-1:0][   PPN_W-1:0] hit_ppn_o,
    output logic [   PORTS-1:0][PGSIZE_W-1:0] hit_size_o,
    output logic [   PORTS-1:0]               hit_read_o,
    output logic [   PORTS-1:0]               hit_write_o,
    input  logic                              fill_i,
    input  logic                              fill_replace_i,
    input  logic [   IDX_W-1:0]               fill_idx_i,
    input  logic [   VPN_W-1:0]               fill_vpn_i,
    input  logic [   PPN_W-1:0]               fill_ppn_i,
    input  logic [PGSIZE_W-1:0]               fill_size_i,
    input  logic                              fill_read_i,
    input  logic                              fill_write_i,
    input  logic                              flush_i
);

  localparam int unsigned LEVEL_W = 9;

  typedef struct packed {
    logic [VPN_W-1:0]    vpn;
    logic [PPN_W-1:0]    ppn;
    logic [PGSIZE_W-1:0] size;
    logic                read;
    logic                write;
  } entry_t;

  logic   [UTLB_ENTRIES-1:0] valid_q;
  entry_t [UTLB_ENTRIES-1:0] entry_q;
  logic   [       IDX_W-1:0] rr_q;

  function automatic logic [VPN_W-1:0] size_mask(logic [PGSIZE_W-1:0] size);
    logic [VPN_W-1:0] mask;
    mask = '1;
    if (size == PGSIZE_2M) mask[LEVEL_W-1:0] = '0;
    if (size == PGSIZE_1G) mask[2*LEVEL_W-1:0] = '0;
    return mask;
  endfunction

  // Lookup ports
  for (genvar p = 0; p < PORTS; p++) begin : g_port
    logic [UTLB_ENTRIES-1:0] match;

    for (genvar i = 0; i < UTLB_ENTRIES; i++) begin : g_cmp
      assign match[i] = valid_q[i] & (((lookup_vpn_i[p] ^ entry_q[i].vpn) & size_mask(
          entry_q[i].size
      )) == '0);
    end

    // Entries never overlap, so an OR of the matching entries is the hit
    always_comb begin
      entry_t hit_entry;
      logic [IDX_W-1:0] hit_idx;
      hit_entry = '0;
      hit_idx   = '0;
      for (int i = 0; i < UTLB_ENTRIES; i++) begin
        if (match[i]) begin
          hit_entry = hit_entry | entry_q[i];
          hit_idx   = hit_idx | IDX_W'(i);
        end
      end
      hit_o[p] = |match;
      hit_idx_o[p] = hit_idx;
      hit_ppn_o[p] = hit_entry.ppn;
      hit_size_o[p] = hit_entry.size;
      hit_read_o[p] = hit_entry.read;
      hit_write_o[p] = hit_entry.write;
    end
  end

  // Victim choice
  logic [IDX_W-1:0] free_idx;
  logic             free_found;
  logic [IDX_W-1:0] fill_idx;

  always_comb begin
    free_idx   = '0;
    free_found = 1'b0;
    for (int i = UTLB_ENTRIES - 1; i >= 0; i--) begin
      if (!valid_q[i]) begin
        free_idx   = IDX_W'(i);
        free_found = 1'b1;
      end
    end
  end

  always_comb begin
    if (fill_replace_i) fill_idx = fill_idx_i;
    else if (free_found) fill_idx = free_idx;
    else fill_idx = rr_q;
  end

  // Valid bits and replacement pointer
  always_ff @(posedge clk_i) begin
    if (!rst_ni || flush_i) begin
      valid_q <= '0;
      rr_q <= '0;
    end else if (fill_i) begin
      valid_q[fill_idx] <= 1'b1;
      if (!fill_replace_i && !free_found) rr_q <= rr_q + 1'b1;
    end
  end

  // Entry contents
  always_ff @(posedge clk_i) begin
    if (fill_i) begin
      entry_q[fill_idx].vpn   <= fill_vpn_i;
      entry_q[fill_idx].ppn   <= fill_ppn_i;
      entry_q[fill_idx].size  <= fill_size_i;
      entry_q[fill_idx].read  <= fill_read_i;
      entry_q[fill_idx].write <= fill_write_i;
    end
  end

endmodule
