// MSHR line CAM and free-entry counts
module fl2_mshr_lookup
  import fl2_pkg::*;
  import fl2_bank_pkg::*;
(
    // Lookup in P0
    input line_addr_t query_line,
    output cam_t query_cam,

    // Command from P2
    input logic cmd_valid,
    input mshr_idx_t cmd_idx,

    // Entry state
    input mshr_state_e state[NUM_MSHRS],
    input op_e op[NUM_MSHRS],
    input line_addr_t line[NUM_MSHRS],
    input way_idx_t way[NUM_MSHRS],
    input logic way_valid[NUM_MSHRS],
    input logic miss[NUM_MSHRS],
    input logic victim[NUM_MSHRS],
    input tag_t victim_tag[NUM_MSHRS],
    input wb_idx_t victim_wb_idx[NUM_MSHRS],
    input logic fill_error[NUM_MSHRS],
    input logic refetch[NUM_MSHRS],
    input core_mask_t reserved_ports[NUM_MSHRS],
    input core_mask_t error_ports[NUM_MSHRS],
    input logic [NUM_MSHRS-1:0] walk_kept,

    // Resources
    output logic [MSHR_COUNT_W-1:0] free_count,
    output logic [2:0] free_over,
    output mshr_idx_t free_idx,
    output mshr_idx_t busy_idx,
    output logic [NUM_MSHRS-1:0] fill_pending
);

  // Lookup
  always_comb begin
    query_cam = '0;
    for (int unsigned m = 0; m < NUM_MSHRS; m++) begin
      if (state[m] != M_FREE && line[m] == query_line) begin
        query_cam.line_hit = 1'b1;
        query_cam.line_idx = mshr_idx_t'(m);
        query_cam.line_reserved = state[m] == M_RESERVED;
        query_cam.line_mergeable = state[m] == M_ACTIVE && miss[m] && !fill_error[m]
            && (op[m] inside {OP_READ_SHARED, OP_READ_NOSNOOP});
        query_cam.line_refetch = refetch[m];
        query_cam.reserved_ports = reserved_ports[m];
        query_cam.error_ports = error_ports[m];
      end
      if (state[m] == M_ACTIVE && victim[m] && victim_tag[m] == line_tag(
              query_line
          ) && line_set(
              line[m]
          ) == line_set(
              query_line
          )) begin
        query_cam.victim_hit = 1'b1;
        query_cam.victim_idx = mshr_idx_t'(m);
        query_cam.victim_wb  = victim_wb_idx[m];
      end
      if (state[m] != M_FREE && way_valid[m] && line_set(line[m]) == line_set(query_line)) begin
        query_cam.set_ways[way[m]] = 1'b1;
        if (!query_cam.set_any) begin
          query_cam.set_any = 1'b1;
          query_cam.set_idx = mshr_idx_t'(m);
        end
      end
      if (walk_kept[m] && line[m] == query_line) begin
        query_cam.line_walk = 1'b1;
      end
      if (walk_kept[m] && line_set(line[m]) == line_set(query_line)) begin
        if (way_valid[m]) query_cam.walk_ways[way[m]] = 1'b1;
        query_cam.walk_idx = mshr_idx_t'(m);
        query_cam.walk_way = way[m];
      end
    end
  end

  // Free entries. The arbiter only asks whether more entries are free than its requests
  // in P1 and P2 need, at most two, so it gets counts saturated at three, which settle
  // sooner than the full count.
  function automatic logic [1:0] add_saturated(logic [1:0] a, logic [1:0] b);
    logic [2:0] sum;
    sum = 3'(a) + 3'(b);
    return (sum > 3'd3) ? 2'd3 : sum[1:0];
  endfunction

  logic [1:0] free_tree[2*NUM_MSHRS-1];

  always_comb begin
    for (int unsigned m = 0; m < NUM_MSHRS; m++) begin
      free_tree[NUM_MSHRS-1+m] = {1'b0, state[m] == M_FREE};
    end
    for (int m = int'(NUM_MSHRS) - 2; m >= 0; m--) begin
      free_tree[m] = add_saturated(free_tree[2*m+1], free_tree[2*m+2]);
    end
    for (int unsigned k = 0; k < 3; k++) begin
      free_over[k] = free_tree[0] > 2'(k);
    end
  end

  always_comb begin
    free_count = '0;
    free_idx   = '0;
    for (int m = int'(NUM_MSHRS) - 1; m >= 0; m--) begin
      if (state[m] == M_FREE) begin
        free_idx = mshr_idx_t'(m);
      end
    end
    for (int unsigned m = 0; m < NUM_MSHRS; m++) begin
      free_count += MSHR_COUNT_W'(state[m] == M_FREE);
    end
  end

  always_comb begin
    // The MSHR that P2 updates now may be freed by it, so it is never the one named
    busy_idx = '0;
    for (int m = int'(NUM_MSHRS) - 1; m >= 0; m--) begin
      if (state[m] != M_FREE && !(cmd_valid && cmd_idx == mshr_idx_t'(m))) begin
        busy_idx = mshr_idx_t'(m);
      end
    end
    for (int unsigned m = 0; m < NUM_MSHRS; m++) begin
      fill_pending[m] = state[m] == M_ACTIVE && miss[m];
    end
  end

endmodule
