// Assertions for ev_cmt against shadows of the response queue and the live IDs
module ev_cmt_chk
  import ev_pkg::*;
(
    input logic                                  clk_i,
    input logic                                  rst_ni,
    input logic                                  push_valid_i,
    input logic                                  push_ready_i,
    input resp_entry_t                           push_entry_i,
    input logic                                  ans_valid_i,
    input mem_ans_t                              ans_i,
    input logic                                  alloc_valid_i,
    input logic        [               ID_W-1:0] alloc_id_i,
    input logic                                  free_valid_i,
    input logic        [               ID_W-1:0] free_id_i,
    input logic        [     NUM_UNIT_PORTS-1:0] port_valid_i,
    input logic        [     NUM_UNIT_PORTS-1:0] port_last_i,
    input logic        [NUM_UNIT_PORTS*ID_W-1:0] port_id_i,
    input logic        [     NUM_UNIT_PORTS-1:0] done_valid_i,
    input logic        [     NUM_UNIT_PORTS-1:0] done_last_i,
    input logic        [NUM_UNIT_PORTS*ID_W-1:0] done_id_i,
    input logic                                  val_valid_i,
    input logic        [               XLEN-1:0] val_value_i,
    input logic                                  resp_valid_i,
    input logic                                  resp_ready_i,
    input logic        [        RESP_KIND_W-1:0] resp_kind_i,
    input logic        [               XLEN-1:0] resp_value_i,
    input logic        [            CAUSE_W-1:0] resp_cause_i,
    input logic        [           VSTART_W-1:0] resp_elem_i,
    input logic        [            VADDR_W-1:0] resp_tval_i,
    input logic                                  fflags_valid_i,
    input logic        [           FFLAGS_W-1:0] fflags_i,
    input logic                                  vxsat_valid_i,
    input logic                                  drained_i,
    input logic                                  mem_busy_i
);

  localparam int unsigned SHADOW_DEPTH = 2 * RESPQ_DEPTH;
  localparam int unsigned SHADOW_W = $clog2(SHADOW_DEPTH);

  // Shadow response queue
  resp_entry_t shadow[SHADOW_DEPTH];
  logic [SHADOW_W-1:0] sh_head;
  logic [SHADOW_W-1:0] sh_tail;
  logic [SHADOW_W:0] sh_count;
  logic sh_pending;
  logic [SHADOW_W-1:0] sh_pend_idx;

  logic push;
  logic pop;
  resp_entry_t expected;

  assign push = push_valid_i && push_ready_i;
  assign pop  = resp_valid_i && resp_ready_i;

  function automatic resp_entry_t answered(resp_entry_t entry, mem_ans_t answer);
    resp_entry_t result;
    result = entry;
    result.kind = answer.kind;
    result.cause = answer.cause;
    result.elem = answer.elem;
    result.tval = answer.vaddr;
    result.value = XLEN'(answer.elem);
    result.mem = 1'b0;
    return result;
  endfunction

  // Shadow of the scalar values not yet sent
  logic [XLEN-1:0] values[SHADOW_DEPTH];
  logic [SHADOW_W-1:0] val_head;
  logic [SHADOW_W-1:0] val_tail;
  logic [SHADOW_W:0] val_count;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      val_head  <= '0;
      val_tail  <= '0;
      val_count <= '0;
    end else begin
      if (val_valid_i) begin
        values[val_tail] <= val_value_i;
        val_tail <= val_tail + 1'b1;
      end
      if (pop && shadow[sh_head].val_pend) val_head <= val_head + 1'b1;
      val_count <= val_count + (SHADOW_W + 1)'(val_valid_i) -
          (SHADOW_W + 1)'(pop && shadow[sh_head].val_pend);
    end
  end

  always_comb begin
    expected = shadow[sh_head];
    if (sh_pending && sh_pend_idx == sh_head && ans_valid_i) expected = answered(expected, ans_i);
    if (expected.val_pend) expected.value = values[val_head];
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      sh_head <= '0;
      sh_tail <= '0;
      sh_count <= '0;
      sh_pending <= 1'b0;
      sh_pend_idx <= '0;
    end else begin
      if (push) begin
        shadow[sh_tail] <= (push_entry_i.mem && ans_valid_i && !sh_pending) ? answered(
            push_entry_i, ans_i
        ) : push_entry_i;
        sh_tail <= sh_tail + 1'b1;
      end
      if (ans_valid_i && sh_pending) shadow[sh_pend_idx] <= answered(shadow[sh_pend_idx], ans_i);
      if (push && push_entry_i.mem && (sh_pending || !ans_valid_i)) begin
        sh_pending  <= 1'b1;
        sh_pend_idx <= sh_tail;
      end else if (ans_valid_i) begin
        sh_pending <= 1'b0;
      end
      if (pop) sh_head <= sh_head + 1'b1;
      sh_count <= sh_count + (SHADOW_W + 1)'(push) - (SHADOW_W + 1)'(pop);
    end
  end

  // Shadow of live and finished IDs
  logic [NUM_IDS-1:0] live;
  logic [NUM_IDS-1:0] done;
  logic [ID_W-1:0] oldest;
  logic [ID_W-1:0] next_alloc;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      live <= '0;
      done <= '0;
      oldest <= '0;
      next_alloc <= '0;
    end else begin
      for (int u = 0; u < NUM_UNIT_PORTS; u++) begin
        if (done_valid_i[u] && done_last_i[u]) done[done_id_i[u*ID_W+:ID_W]] <= 1'b1;
      end
      if (free_valid_i) begin
        live[free_id_i] <= 1'b0;
        oldest <= free_id_i + 1'b1;
      end
      if (alloc_valid_i) begin
        live[alloc_id_i] <= 1'b1;
        done[alloc_id_i] <= 1'b0;
        next_alloc <= alloc_id_i + 1'b1;
      end
    end
  end

  logic done_of_live;
  always_comb begin
    done_of_live = 1'b1;
    for (int u = 0; u < NUM_UNIT_PORTS; u++) begin
      if (done_valid_i[u] && !live[done_id_i[u*ID_W+:ID_W]]) done_of_live = 1'b0;
    end
  end

  // Reset: nothing valid and nothing ready
  a_reset_quiet :
  assert property (@(posedge clk_i) !rst_ni |->
      !resp_valid_i && !push_ready_i && !free_valid_i && !fflags_valid_i && !vxsat_valid_i);

  // One response per record, in order, with the answer applied
  a_resp_has_record :
  assert property (@(posedge clk_i) disable iff (!rst_ni) resp_valid_i |-> sh_count != '0);

  a_resp_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) resp_valid_i |->
      resp_kind_i == expected.kind && resp_value_i == expected.value &&
      resp_cause_i == expected.cause && resp_elem_i == expected.elem &&
      resp_tval_i == expected.tval);

  a_resp_has_value :
  assert property (@(posedge clk_i) disable iff (!rst_ni) resp_valid_i && expected.val_pend |->
      val_count != '0);

  a_value_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) val_count <= (SHADOW_W + 1)'(RESPQ_DEPTH));

  a_resp_not_pending :
  assert property (@(posedge clk_i) disable iff (!rst_ni) resp_valid_i |->
      !(sh_pending && sh_pend_idx == sh_head) || ans_valid_i);

  a_resp_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) resp_valid_i && !resp_ready_i |=>
      resp_valid_i && $stable(
      resp_kind_i
  ) && $stable(
      resp_value_i
  ) && $stable(
      resp_cause_i
  ) && $stable(
      resp_elem_i
  ) && $stable(
      resp_tval_i
  ));

  a_queue_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_ready_i |->
      sh_count < (SHADOW_W + 1)'(RESPQ_DEPTH));

  // The registered ready loses no cycle of entry
  a_ready_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sh_count < (SHADOW_W + 1)'(RESPQ_DEPTH) |->
      push_ready_i);

  // A page check answer needs a pending memory record
  a_ans_pending :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ans_valid_i |->
      sh_pending || (push && push_entry_i.mem));

  // Retirement of the oldest, finished ID
  a_alloc_free_id :
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_valid_i |->
      !live[alloc_id_i] && alloc_id_i == next_alloc);

  a_done_live :
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_of_live);

  // Done reports are taken one cycle after the port
  a_done_registered :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $past(
      rst_ni
  ) |-> done_valid_i == $past(
      port_valid_i
  ) && (done_last_i & done_valid_i) == $past(
      port_last_i & port_valid_i
  ));

  a_done_id_registered :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $past(
      rst_ni
  ) |-> done_id_i == $past(
      port_id_i
  ));

  // The release leaves a register in the cycle after the retirement, so the
  // registered last done is already in the shadow
  a_retire_done :
  assert property (@(posedge clk_i) disable iff (!rst_ni) free_valid_i |->
      live[free_id_i] && done[free_id_i] && free_id_i == oldest);

  a_fflags_nonzero :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fflags_valid_i |-> fflags_i != '0);

  // drained means nothing is left anywhere
  a_drained_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni) drained_i |->
      live == '0 && sh_count == '0 && !mem_busy_i && !sh_pending);

  // Flag updates are over before drained rises
  a_drained_no_flags :
  assert property (@(posedge clk_i) disable iff (!rst_ni) drained_i |-> !fflags_valid_i && !vxsat_valid_i);

endmodule

bind ev_cmt ev_cmt_chk u_ev_cmt_chk (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .push_valid_i  (resp_in.valid),
    .push_ready_i  (resp_in.ready),
    .push_entry_i  (resp_in.entry),
    .ans_valid_i   (ans.valid),
    .ans_i         (ans.ans),
    .alloc_valid_i (sb.alloc_valid),
    .alloc_id_i    (sb.alloc_id),
    .free_valid_i  (sb.free_valid),
    .free_id_i     (sb.free_id),
    .port_valid_i  (port_valid),
    .port_last_i   (port_last),
    .port_id_i     (port_id),
    .done_valid_i  (done_valid),
    .done_last_i   (done_last),
    .done_id_i     (done_id),
    .val_valid_i   (val.valid),
    .val_value_i   (val.value),
    .resp_valid_i  (resp_valid_o),
    .resp_ready_i  (resp_ready_i),
    .resp_kind_i   (resp_kind_o),
    .resp_value_i  (resp_value_o),
    .resp_cause_i  (resp_cause_o),
    .resp_elem_i   (resp_elem_o),
    .resp_tval_i   (resp_tval_o),
    .fflags_valid_i(fflags_valid_o),
    .fflags_i      (fflags_o),
    .vxsat_valid_i (vxsat_valid_o),
    .drained_i     (drained_o),
    .mem_busy_i    (mem_busy_o)
);
