`include "tb_block.svh"

package tb_pkg;
  import `TB_BLOCK_PKG::*;

  localparam int PRINT_LIMIT = 20;
  localparam longint HANG_CYCLES = 20_000;
  localparam longint NOT_CHECKED = -1;

  // expected values are held at the widest stream, and at least an AXI read beat wide
  localparam int VALUE_W = (EVENT_W > 128) ? EVENT_W : 128;

  // stimulus records
  typedef struct {
    longint cycle;
    int segment;
    logic [DESC_W-1:0] data;
  } desc_item_t;

  typedef struct {
    longint cycle;
    logic [63:0] ns;
    logic [63:0] increment;
  } time_item_t;

  typedef struct {
    longint cycle;
    logic   value;
  } level_item_t;

  typedef struct {
    longint cycle;
    int segment;
    logic [11:0] addr;
    logic [31:0] data;
    logic [3:0] strobe;
  } write_item_t;

  typedef struct {
    longint cycle;
    int segment;
    logic [11:0] addr;
  } read_item_t;

  typedef struct {
    longint cycle;
    longint length;
  } reset_item_t;

  // run state shared by the checkers
  string test_name;
  int unsigned failures;
  longint end_cycle;

  function automatic void report(string text);
    failures++;
    if (failures <= PRINT_LIMIT) $display("%s %s", test_name, text);
    if (failures == PRINT_LIMIT)
      $display("%s more mismatches are counted but not printed", test_name);
  endfunction

  // line parsing
  function automatic bit is_space(byte character);
    return character == " " || character == "\t" || character == "\n" || character == "\r";
  endfunction

  function automatic void split(string line, ref string tokens[$]);
    int start;
    start = -1;
    tokens.delete();
    for (int i = 0; i <= line.len(); i++) begin
      if (i == line.len() || is_space(line.getc(i))) begin
        if (start >= 0) tokens.push_back(line.substr(start, i - 1));
        start = -1;
      end else if (start < 0) begin
        start = i;
      end
    end
  endfunction

  function automatic bit parse_dec(string token, output logic [63:0] value);
    value = '0;
    if (token.len() == 0 || token.len() > 20) return 0;
    for (int i = 0; i < token.len(); i++) begin
      byte character = token.getc(i);
      if (character < "0" || character > "9") return 0;
      value = value * 10 + 64'(character - "0");
    end
    return 1;
  endfunction

  function automatic bit hex_digit(byte character, output logic [3:0] nibble);
    nibble = '0;
    if (character >= "0" && character <= "9") nibble = 4'(character - 8'h30);
    else if (character >= "a" && character <= "f") nibble = 4'(character - 8'h57);
    else if (character >= "A" && character <= "F") nibble = 4'(character - 8'h37);
    else return 0;
    return 1;
  endfunction

  function automatic bit parse_hex(string token, int digits, output logic [VALUE_W-1:0] value);
    logic [3:0] nibble;
    value = '0;
    if (token.len() == 0 || token.len() > digits) return 0;
    for (int i = 0; i < token.len(); i++) begin
      if (!hex_digit(token.getc(i), nibble)) return 0;
      value = {value[VALUE_W-5:0], nibble};
    end
    return 1;
  endfunction

  function automatic bit parse_desc(string token, output logic [DESC_W-1:0] value);
    logic [3:0] nibble;
    value = '0;
    if (token.len() == 0 || token.len() > DESC_W / 4) return 0;
    for (int i = 0; i < token.len(); i++) begin
      if (!hex_digit(token.getc(i), nibble)) return 0;
      value = {value[DESC_W-5:0], nibble};
    end
    return 1;
  endfunction

  // a dash leaves the cycle unchecked
  function automatic bit parse_cycle(string token, bit allow_dash, output longint cycle);
    logic [63:0] value;
    cycle = NOT_CHECKED;
    if (allow_dash && token == "-") return 1;
    if (!parse_dec(token, value) || value[63]) return 0;
    cycle = longint'(value);
    return 1;
  endfunction

  typedef enum int {
    SHOW_ACCEPT,
    SHOW_VERDICT,
    SHOW_EVENT,
    SHOW_WRITE,
    SHOW_READ
  } show_e;

  // expected transfers of one stream, compared in order
  /* verilator lint_off DECLFILENAME */  // the checker class shares the run state of this package
  class tb_expect;
    string name;
    show_e show;
    longint cycles[$];
    logic [VALUE_W-1:0] values[$];
    logic [VALUE_W-1:0] masks[$];
    int unsigned index;

    function new(string stream, show_e style);
      name  = stream;
      show  = style;
      index = 0;
    endfunction

    function void add(longint cycle, logic [VALUE_W-1:0] value, logic [VALUE_W-1:0] mask);
      cycles.push_back(cycle);
      values.push_back(value);
      masks.push_back(mask);
    endfunction

    function int outstanding();
      return cycles.size();
    endfunction

    function string text(longint cycle, logic [VALUE_W-1:0] value);
      string cycle_text;
      cycle_text = (cycle == NOT_CHECKED) ? "-" : $sformatf("%0d", cycle);
      case (show)
        SHOW_VERDICT: return $sformatf("(%s, %h)", cycle_text, value[VERDICT_W-1:0]);
        SHOW_EVENT: return $sformatf("(%s, %h)", cycle_text, value[EVENT_W-1:0]);
        SHOW_WRITE: return $sformatf("(%s, %0d)", cycle_text, value[1:0]);
        SHOW_READ: return $sformatf("(%s, %0d %08h)", cycle_text, value[33:32], value[31:0]);
        default: return $sformatf("(%s)", cycle_text);
      endcase
    endfunction

    function void observe(longint cycle, logic [VALUE_W-1:0] value);
      longint expected_cycle;
      logic [VALUE_W-1:0] expected_value;
      logic [VALUE_W-1:0] mask;
      string expected_text;
      string seen_text;

      seen_text = text(cycle, value);
      if (cycles.size() == 0) begin
        report($sformatf("%s %0d expected none seen %s", name, index, seen_text));
        index++;
        return;
      end

      expected_cycle = cycles.pop_front();
      expected_value = values.pop_front();
      mask = masks.pop_front();
      expected_text = text(expected_cycle, expected_value);
      if ((expected_cycle != NOT_CHECKED && expected_cycle != cycle) ||
          ((value ^ expected_value) & mask) != '0 || cycle > end_cycle)
        report($sformatf("%s %0d expected %s seen %s", name, index, expected_text, seen_text));
      index++;
    endfunction

    function void drain();
      string expected_text;
      while (cycles.size() != 0) begin
        expected_text = text(cycles[0], values[0]);
        report($sformatf("%s %0d expected %s seen none", name, index, expected_text));
        void'(cycles.pop_front());
        void'(values.pop_front());
        void'(masks.pop_front());
        index++;
      end
    endfunction
  endclass

endpackage
