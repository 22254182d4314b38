// ============================================================================
// pag_secded_pkg.sv : Hsiao SECDED code constants
// ============================================================================

package pag_secded_pkg;

  // Smallest r whose 2^(r-1) - r odd-weight columns of weight 3 or more
  // cover every data bit
  function automatic int check_width(input int data_width);
    int width;
    width = 3;
    while ((2 ** (width - 1)) - width < data_width) begin
      width++;
    end
    return width;
  endfunction

  function automatic int popcount(input int value);
    int count;
    count = 0;
    for (int bit_index = 0; bit_index < 31; bit_index++) begin
      count += int'(value[bit_index]);
    end
    return count;
  endfunction

  // Data columns are the r-bit values of odd weight 3, 5, 7 and so on, taken
  // in order of weight and then of value, so data bit 0 gets 7 and bit 1
  // gets 11. A previous column of 0 gives the first one.
  function automatic int next_column(input int check_w, input int previous);
    int weight;
    weight = popcount(previous);
    if (weight < 3) begin
      return 7;
    end
    for (int value = previous + 1; value < 2 ** check_w; value++) begin
      if (popcount(value) == weight) begin
        return value;
      end
    end
    return 2 ** (weight + 2) - 1;
  endfunction

endpackage
