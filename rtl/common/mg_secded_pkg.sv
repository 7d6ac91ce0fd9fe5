// SECDED code construction

package mg_secded_pkg;

  localparam int unsigned MAX_DATA_W = 1024;
  localparam int unsigned MAX_CHECK_W = 12;

  // Check bits needed so the odd-weight columns of three or more bits cover the data
  function automatic int unsigned check_width(int unsigned data_w);
    for (int unsigned width = 3; width <= MAX_CHECK_W; width++) begin
      if ((1 << (width - 1)) - width >= data_w) begin
        return width;
      end
    end
    return 0;
  endfunction

  // One row of the Hsiao check matrix. Data columns take the odd-weight values
  // in order of weight, then of value.
  function automatic logic [MAX_DATA_W-1:0] row_mask(int unsigned data_w, int unsigned row);
    logic [MAX_DATA_W-1:0] mask;
    int unsigned check_w;
    int unsigned found;
    mask = '0;
    check_w = check_width(data_w);
    found = 0;
    for (int unsigned weight = 3; weight <= check_w; weight += 2) begin
      for (int unsigned value = 0; value < (1 << check_w); value++) begin
        if ($countones(value) == weight && found < data_w) begin
          mask[found] = 1'((value >> row) & 1);
          found++;
        end
      end
    end
    return mask;
  endfunction

endpackage
