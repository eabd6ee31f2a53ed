// Shared testbench types, stimulus queues and the upset registry.
package vae_tb_pkg;

  // LIMITS
  localparam int unsigned MAX_MODULES = 3;
  localparam int unsigned FRAME_WORDS = 6;
  localparam int unsigned MAX_ENTRIES = 48;
  localparam int unsigned APB_LIMIT_CYCLES = 36;  // access time limit of the specification
  localparam int unsigned APB_TIMEOUT_CYCLES = 64;  // the testbench gives up here

  // ERRORS OUTSIDE THE COMPARISON
  int unsigned tb_errors;

  function automatic void tb_error(string text);
    tb_errors++;
    $display("ERROR %s", text);
  endfunction

  // LINK ITEMS
  typedef struct {
    longint start;
    int unsigned gaps;
    bit raw;
    logic [63:0] words[FRAME_WORDS];
    int line;
  } link_item_t;

  typedef struct {
    logic [63:0] word;
    int line;
  } link_slot_t;

  link_slot_t link_schedule[MAX_MODULES][longint];  // by cycle

  // Frames may interleave with gaps, but one link carries one word a cycle.
  function automatic void schedule_link(int m, link_item_t item);
    longint cycle = item.start;
    for (int word = 0; word < (item.raw ? 1 : int'(FRAME_WORDS)); word++) begin
      if (!item.raw && item.gaps[word]) cycle++;
      if (link_schedule[m].exists(cycle))
        tb_error($sformatf("stim line %0d: link %0d word %0d falls in the cycle of a word of line %0d",
                           item.line, m, word, link_schedule[m][cycle].line));
      else link_schedule[m][cycle] = '{word: item.words[word], line: item.line};
      cycle++;
    end
  endfunction

  // APB OPERATIONS
  typedef struct {
    longint start;
    bit write;
    logic [11:0] addr;
    logic [31:0] data;
    int index;
    int line;
  } apb_op_t;

  typedef struct {
    int index;
    longint setup;
    longint done;
    logic [31:0] rdata;
    logic slverr;
    bit timeout;
  } apb_result_t;

  apb_op_t apb_queue[$];
  apb_result_t apb_results[$];
  bit apb_busy;

  // THRESHOLD RECORDS
  // Used for the expected records and for the records parsed back from
  // the lanes. The crossing is the one of the last word.
  typedef struct {
    bit open;
    int first;
    int crossing;
    int words;
    int count;
    int sum;
    int age;
    int cut;
    int bx;
    logic [12:0] entries[MAX_ENTRIES];
    int line;
  } record_t;

  // UPSET REGISTRY
  // Every bound vae_tb_upset instance registers here at time zero. A flip
  // is requested by setting the target fields and bumping upset_request.
  int unsigned upset_count;
  int unsigned upset_width[$];
  string upset_name[$];
  int upset_target = -1;
  int unsigned upset_copy;
  int unsigned upset_bit;
  int unsigned upset_request;
  int unsigned upset_done;

  function automatic int unsigned upset_register(int unsigned width, string name);
    upset_width.push_back(width);
    upset_name.push_back(name);
    upset_count++;
    return upset_count - 1;
  endfunction

  // TEXT PARSING
  function automatic void split_words(string line, ref string tokens[$]);
    int start = -1;
    tokens.delete();
    for (int i = 0; i <= line.len(); i++) begin
      bit blank = (i == line.len()) || (line.getc(i) inside {" ", "\t", "\n", 8'd13});
      if (blank && start >= 0) begin
        tokens.push_back(line.substr(start, i - 1));
        start = -1;
      end else if (!blank && start < 0) begin
        start = i;
      end
    end
  endfunction

  function automatic bit is_decimal(string token);
    if (token.len() == 0) return 0;
    for (int i = 0; i < token.len(); i++) begin
      byte character = token.getc(i);
      if (!(character >= "0" && character <= "9") && !(i == 0 && character == "-" && token.len() > 1))
        return 0;
    end
    return 1;
  endfunction

  function automatic bit parse_hex(string token, output logic [63:0] value);
    value = '0;
    if (token.len() == 0 || token.len() > 16) return 0;
    for (int i = 0; i < token.len(); i++) begin
      byte character = token.getc(i);
      logic [3:0] digit;
      if (character >= "0" && character <= "9") digit = 4'(character - "0");
      else if (character >= "a" && character <= "f") digit = 4'(character - "a" + 10);
      else if (character >= "A" && character <= "F") digit = 4'(character - "A" + 10);
      else return 0;
      value = {value[59:0], digit};
    end
    return 1;
  endfunction

endpackage
