// ============================================================================
// tb_l2_board.svh : cycle count, line data and error report
// ============================================================================

typedef bit [GRF_LINE_ADDR_W-1:0] tb_l2_line_t;
typedef bit [GRF_LINE_W-1:0] tb_l2_data_t;

localparam int TB_L2_NONE = -1;

// ----------------------------------------------------------------------------
// Board shared by the models
// ----------------------------------------------------------------------------

// The latest value of every line is kept here. The LSU model writes it on a
// store, and the home model on a write by another core. Every read and every
// answer with data is compared with it.
class tb_l2_board;

  longint      cycle;
  int          errors;
  bit          log_on;
  int          covers    [string];
  tb_l2_data_t latest_data[tb_l2_line_t];

  // Event counts as the registers must show them
  longint      events    [GRF_L2_EV_COUNT];

  function new();
    log_on = $test$plusargs("log");
  endfunction

  function void fail(string who, string message);
    errors++;
    $error("%s cycle %0d: %s", who, cycle, message);
  endfunction

  function void note(string who, string message);
    if (log_on) $display("log %s cycle %0d: %s", who, cycle, message);
  endfunction

  function void hit(string name);
    if (!covers.exists(name)) covers[name] = 0;
    covers[name]++;
  endfunction

  function void count(int event_index);
    events[event_index]++;
  endfunction

  function void clear_events();
    foreach (events[i]) events[i] = 0;
  endfunction

  // Memory content before any write, different for every line
  static function tb_l2_data_t first_data(tb_l2_line_t line);
    tb_l2_data_t     data;
    longint unsigned mix;
    for (int i = 0; i < GRF_DW_PER_LINE; i++) begin
      mix = (64'(line) << 3 | 64'(i)) * 64'h9E37_79B9_7F4A_7C15;
      mix = (mix ^ (mix >> 29)) * 64'hBF58_476D_1CE4_E5B9;
      mix = mix ^ (mix >> 32);
      data[64*i+:64] = mix;
    end
    return data;
  endfunction

  function tb_l2_data_t latest(tb_l2_line_t line);
    if (latest_data.exists(line)) return latest_data[line];
    return first_data(line);
  endfunction

  function void write(tb_l2_line_t line, tb_l2_data_t data);
    latest_data[line] = data;
  endfunction

  // Text of one of two names; a conditional of two literals of different
  // lengths pads the shorter one in Verilator
  static function string choose(bit condition, string when_true, string when_false);
    return condition ? when_true : when_false;
  endfunction

endclass
