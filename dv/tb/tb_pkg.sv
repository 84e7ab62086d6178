// Shared testbench helpers: case files, tokens and a deterministic generator
package tb_pkg;

  timeunit 1ps; timeprecision 1ps;

  localparam time CLK_PERIOD = 2222ps;
  localparam time CLK_HALF = 1111ps;

  // Combinational outputs settle this long after the falling edge
  localparam time SETTLE = 100ps;

  // Cycle counts read IN_RESET until the first edge that samples rst_n high
  localparam longint IN_RESET = -2;

  string case_dir = ".";

  // Set by the host when rst_n first falls, after the power-up cycles
  bit reset_applied = 1'b0;

  function automatic string case_path(string name);
    return {case_dir, "/", name};
  endfunction

  // Text of a params.txt line after its key, or "" when the key is absent
  function automatic string param_text(string key);
    int fd;
    string line;
    string word;
    fd = $fopen(case_path("params.txt"), "r");
    if (fd == 0) begin
      $fatal(1, "cannot open %s", case_path("params.txt"));
    end
    while ($fgets(
        line, fd
    ) > 0) begin
      if ($sscanf(line, "%s", word) == 1 && word == key) begin
        $fclose(fd);
        return line.substr(word.len(), line.len() - 1);
      end
    end
    $fclose(fd);
    return "";
  endfunction

  function automatic bit is_space(byte c);
    return c == " " || c == "\t" || c == "\n" || c == "\r";
  endfunction

  // Split a line into whitespace-separated tokens
  function automatic void split(string text, ref string tokens[$]);
    int pos;
    int first;
    tokens.delete();
    pos = 0;
    while (pos < text.len()) begin
      while (pos < text.len() && is_space(text[pos])) pos++;
      if (pos >= text.len()) break;
      first = pos;
      while (pos < text.len() && !is_space(text[pos])) pos++;
      tokens.push_back(text.substr(first, pos - 1));
    end
  endfunction

  function automatic longint param_int(string key, longint fallback);
    string  tokens[$];
    longint value;
    split(param_text(key), tokens);
    if (tokens.size() == 0) return fallback;
    if ($sscanf(tokens[0], "%d", value) != 1) begin
      $fatal(1, "params.txt: %s has no integer value", key);
    end
    return value;
  endfunction

  function automatic void param_list(string key, ref longint values[$]);
    string  tokens[$];
    longint value;
    values.delete();
    split(param_text(key), tokens);
    foreach (tokens[index]) begin
      if ($sscanf(tokens[index], "%d", value) != 1) begin
        $fatal(1, "params.txt: %s has a bad list entry '%s'", key, tokens[index]);
      end
      values.push_back(value);
    end
  endfunction

  function automatic void param_real_list(string key, ref real values[$]);
    string tokens[$];
    real   value;
    values.delete();
    split(param_text(key), tokens);
    foreach (tokens[index]) begin
      if ($sscanf(tokens[index], "%f", value) != 1) begin
        $fatal(1, "params.txt: %s has a bad list entry '%s'", key, tokens[index]);
      end
      values.push_back(value);
    end
  endfunction

  function automatic longint parse_hex(string text);
    longint value;
    if ($sscanf(text, "%h", value) != 1) begin
      $fatal(1, "bad hex value '%s'", text);
    end
    return value;
  endfunction

  // xorshift32, so that both simulators draw the same stream for a seed
  function automatic int unsigned next_random(ref int unsigned state);
    state ^= state << 13;
    state ^= state >> 17;
    state ^= state << 5;
    return state;
  endfunction

  function automatic int unsigned seed_state(longint seed, int unsigned salt);
    int unsigned state;
    state = int'(seed) ^ (salt * 32'h9E37_79B9) ^ 32'h2545_F491;
    if (state == 0) state = 32'h1234_5678;
    void'(next_random(state));
    return state;
  endfunction

  // True with the given percent chance
  function automatic bit chance(ref int unsigned state, int percent);
    return (next_random(state) % 100) < percent;
  endfunction

endpackage
