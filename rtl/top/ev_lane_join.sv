// Completion of one lane unit over the four lanes: lane 0 carries the timing and
// the ID, every lane adds its flags
module ev_lane_join
  import ev_pkg::*;
(
    ev_done_if.cmt  lane_done[NUM_LANES],
    ev_done_if.unit done
);

  logic [NUM_LANES-1:0][FFLAGS_W-1:0] lane_fflags;
  logic [NUM_LANES-1:0] lane_vxsat;

  for (genvar l = 0; l < NUM_LANES; l++) begin : g_collect
    assign lane_fflags[l] = lane_done[l].fflags;
    assign lane_vxsat[l]  = lane_done[l].vxsat;
  end

  always_comb begin
    done.valid = lane_done[0].valid;
    done.id = lane_done[0].id;
    done.last = lane_done[0].last;
    done.fflags = '0;
    for (int l = 0; l < NUM_LANES; l++) done.fflags |= lane_fflags[l];
    done.vxsat = |lane_vxsat;
  end

endmodule
