// Testbench shared state

package mtm_tb_pkg;

  // Cycle numbers are counted from the first clock edge and reported relative to
  // cycle_base, the first cycle after STATUS.INIT_DONE was read as 1.
  longint cycle_count;
  longint cycle_base;
  int unsigned error_count;
  int unsigned error_limit = 20;

  function automatic longint now_cycle();
    return cycle_count - cycle_base;
  endfunction

  function automatic void fail(input string message);
    error_count++;
    $display("ERROR [cycle %0d] %s", now_cycle(), message);
  endfunction

  function automatic void note(input string message);
    $display("[cycle %0d] %s", now_cycle(), message);
  endfunction

  // Count the ones of a byte-enable vector
  function automatic int unsigned lanes(input logic [15:0] keep);
    int unsigned count = 0;
    for (int i = 0; i < 16; i++) count += keep[i];
    return count;
  endfunction

  // Check that a byte-enable vector is non-zero and contiguous from lane 0
  function automatic bit keep_ok(input logic [15:0] keep);
    return (keep != 16'h0) && (((keep + 16'h1) & keep) == 16'h0);
  endfunction

  // Split a line of a scenario file into words, dropping any comment
  function automatic void split(input string line, ref string words[$]);
    string word = "";
    words.delete();
    for (int i = 0; i < line.len(); i++) begin
      byte c = line[i];
      if (c == "#") break;
      if (c == 8'd32 || c == 8'd9 || c == 8'd10 || c == 8'd13) begin
        if (word.len() != 0) words.push_back(word);
        word = "";
      end else word = {word, string'(c)};
    end
    if (word.len() != 0) words.push_back(word);
  endfunction

  function automatic longint number(input string word);
    longint value = 0;
    if ($sscanf(word, "%d", value) != 1) fail($sformatf("'%s' is not a number", word));
    return value;
  endfunction

  function automatic logic [63:0] hex(input string word);
    logic [63:0] value = '0;
    if (word.len() > 2 && (word.substr(0, 1) == "0x" || word.substr(0, 1) == "0X"))
      word = word.substr(2, word.len() - 1);
    if ($sscanf(word, "%h", value) != 1) fail($sformatf("'%s' is not hexadecimal", word));
    return value;
  endfunction

endpackage
