// Initial image of the testbench memory
package fl2_tb_axi_mem_pkg;
  import fl2_pkg::*;

  function automatic logic [63:0] mix64(logic [63:0] value);
    logic [63:0] z;
    z = value + 64'h9E37_79B9_7F4A_7C15;
    z = (z ^ (z >> 30)) * 64'hBF58_476D_1CE4_E5B9;
    z = (z ^ (z >> 27)) * 64'h94D0_49BB_1331_11EB;
    return z ^ (z >> 31);
  endfunction

  // Contents of a line that was never written, a hash of seed, line and word
  function automatic line_data_t initial_line(int unsigned seed, line_addr_t line);
    line_data_t data;
    logic [63:0] key;
    for (int word = 0; word < WORDS_PER_LINE; word++) begin
      key = {seed, 32'(line) << 3} | 64'(word);
      data[WORD_W*word+:WORD_W] = mix64(key);
    end
    return data;
  endfunction

endpackage
