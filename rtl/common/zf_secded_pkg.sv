// SECDED code construction

// Every user takes only part of the limits
/* verilator lint_off UNUSEDPARAM */
package zf_secded_pkg;

  // Largest code handled: 10 check bits, up to 502 data bits
  localparam int unsigned MAX_CHK_W = 10;
  localparam int unsigned MAX_DATA_W = 2 ** (MAX_CHK_W - 1) - MAX_CHK_W;
  localparam int unsigned MAX_COLUMNS = 2 ** MAX_CHK_W;

  typedef logic [MAX_CHK_W-1:0] column_t;
  typedef column_t [MAX_DATA_W-1:0] matrix_t;
  typedef logic [MAX_CHK_W-1:0][MAX_DATA_W-1:0] rows_t;

  // Hsiao columns for every data bit, lightest odd weights first. A weight
  // that is used up whole is taken in order, which loads every row equally.
  // From the last, partial weight each pick takes the column whose rows
  // carry the fewest ones so far, to keep the XOR trees balanced.
  function automatic matrix_t data_columns(int unsigned data_w, int unsigned chk_w);
    matrix_t columns;
    logic [MAX_COLUMNS-1:0] taken;
    int unsigned row_load[MAX_CHK_W];
    int unsigned count;
    int unsigned group_size;
    int unsigned best_cost;
    int unsigned best_column;
    int unsigned cost;
    logic found;

    columns = '0;
    taken   = '0;
    count   = 0;
    for (int unsigned row = 0; row < MAX_CHK_W; row++) row_load[row] = 0;

    for (int unsigned weight = 3; weight <= chk_w; weight += 2) begin
      group_size = 0;
      for (int unsigned value = 0; value < 2 ** chk_w; value++) begin
        if ($countones(value) == weight) group_size++;
      end

      // Take a whole weight
      if (data_w - count >= group_size) begin
        for (int unsigned value = 0; value < 2 ** chk_w; value++) begin
          if ($countones(value) == weight) begin
            columns[count] = column_t'(value);
            count++;
          end
        end

      end else begin
        // Pick the rest of a partial weight one by one
        while (count < data_w) begin
          found = 1'b0;
          best_cost = 0;
          best_column = 0;
          for (int unsigned value = 0; value < 2 ** chk_w; value++) begin
            if (!taken[value] && $countones(value) == weight) begin
              cost = 0;
              for (int unsigned row = 0; row < chk_w; row++) begin
                if (value[row]) cost += row_load[row];
              end
              if (!found || cost < best_cost) begin
                found = 1'b1;
                best_cost = cost;
                best_column = value;
              end
            end
          end
          taken[best_column] = 1'b1;
          columns[count] = column_t'(best_column);
          for (int unsigned row = 0; row < chk_w; row++) begin
            if (best_column[row]) row_load[row]++;
          end
          count++;
        end
      end
    end
    return columns;
  endfunction

  // Data bits that feed each check bit
  function automatic rows_t row_masks(matrix_t columns);
    rows_t rows;
    for (int unsigned row = 0; row < MAX_CHK_W; row++) begin
      for (int unsigned bit_index = 0; bit_index < MAX_DATA_W; bit_index++) begin
        rows[row][bit_index] = columns[bit_index][row];
      end
    end
    return rows;
  endfunction

endpackage
/* verilator lint_on UNUSEDPARAM */
