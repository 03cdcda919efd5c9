// Round-robin pick: the first request after the previous winner, wrapping around
module fl2_rr_pick #(
    parameter  int unsigned WIDTH   = 4,
    localparam int unsigned INDEX_W = (WIDTH > 1) ? $clog2(WIDTH) : 1
) (
    input logic [WIDTH-1:0] request,
    input logic [INDEX_W-1:0] previous,
    output logic found,
    output logic [INDEX_W-1:0] index
);

  logic [WIDTH-1:0] after_previous;
  logic found_after;
  logic [INDEX_W-1:0] index_after;
  logic [INDEX_W-1:0] index_any;

  always_comb begin
    for (int i = 0; i < WIDTH; i++) begin
      after_previous[i] = request[i] && (INDEX_W'(i) > previous);
    end
  end

  // Lowest set bit, above the previous winner first
  always_comb begin
    found_after = 1'b0;
    index_after = '0;
    index_any   = '0;
    for (int i = WIDTH - 1; i >= 0; i--) begin
      if (after_previous[i]) begin
        found_after = 1'b1;
        index_after = INDEX_W'(i);
      end
      if (request[i]) begin
        index_any = INDEX_W'(i);
      end
    end
  end

  assign found = |request;
  assign index = found_after ? index_after : index_any;

endmodule
