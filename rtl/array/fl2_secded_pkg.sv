// Hsiao SECDED code construction shared by the encoder and the decoder
package fl2_secded_pkg;

  localparam int unsigned MAX_CHECK_W = 16;

  typedef logic [MAX_CHECK_W-1:0] column_t;

  // Column of data bit index: the index-th odd-weight vector of weight 3 or more,
  // ordered by weight and then by value
  function automatic column_t hsiao_column(int unsigned check_w, int unsigned index);
    int unsigned count;
    count = 0;
    for (int unsigned weight = 3; weight <= check_w; weight += 2) begin
      for (int unsigned value = 0; value < (1 << check_w); value++) begin
        if ($countones(value) == weight) begin
          if (count == index) return column_t'(value);
          count++;
        end
      end
    end
    return '0;
  endfunction

endpackage
