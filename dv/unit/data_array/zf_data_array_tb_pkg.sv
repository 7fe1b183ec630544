// Data-array testbench shared state

package zf_data_array_tb_pkg;

  localparam int unsigned BANKS = zf_pkg::DATA_BANKS;

  // Macro enables seen per bank since the last check
  int unsigned macro_enables[BANKS];

  // Bit-flip request for the macro whose path starts with inject_prefix
  string inject_prefix;
  int unsigned inject_addr;
  int unsigned inject_bit;
  bit inject_pending;
  int unsigned inject_count;

  // Position of pattern in text, or -1
  function automatic int find(string text, string pattern);
    for (int index = 0; index + pattern.len() <= text.len(); index++) begin
      if (text.substr(index, index + pattern.len() - 1) == pattern) return index;
    end
    return -1;
  endfunction

  // Bank number of a macro path, or -1 outside the data array
  function automatic int bank_of(string path);
    int start;
    int value;
    start = find(path, "g_bank[");
    if (start < 0) return -1;
    value = 0;
    for (int index = start + 7; index < path.len() && path[index] != "]"; index++) begin
      value = value * 10 + int'(path[index] - "0");
    end
    return value;
  endfunction

endpackage
