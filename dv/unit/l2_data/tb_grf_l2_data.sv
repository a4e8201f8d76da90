// ============================================================================
// tb_grf_l2_data.sv : unit testbench for grf_l2_data
// ============================================================================

`timescale 1ns / 1ps

module tb_grf_l2_data;

  localparam int GROUPS = 4;
  localparam int WAYS = 8;
  localparam int SETS = 1024;
  localparam int LINE_W = 512;
  localparam int IDLE_GATE = 16;
  localparam int RANDOM_OPS = 6000;

  localparam logic [1:0] WSRC_FILL = 2'd0;
  localparam logic [1:0] WSRC_WB = 2'd1;
  localparam logic [1:0] WSRC_ANS = 2'd2;
  localparam logic [1:0] WSRC_WBB = 2'd3;
  localparam logic [1:0] DEST_UP = 2'd0;

  typedef enum int {
    OP_IDLE,
    OP_READ,
    OP_WRITE,
    OP_FILL,
    OP_SOURCE
  } op_kind_t;

  typedef struct {
    op_kind_t   kind;
    logic [9:0] set;
    logic [2:0] way;
    logic [1:0] wsrc;
    logic [1:0] dest;
    logic [3:0] tag;
    bit         spare_wake;   // t1 wakes a second group that t2 leaves alone
    logic [1:0] spare_group;
  } op_t;

  // --------------------------------------------------------------------------
  // Clock, reset and DUT signals
  // --------------------------------------------------------------------------

  logic              clk;
  logic              rst_n;
  logic [GROUPS-1:0] l2p_t1_group_use;
  logic              l2p_t2_acc;
  logic [       9:0] l2p_t2_acc_set;
  logic [       2:0] l2p_t2_acc_way;
  logic              l2p_t2_wr;
  logic [       1:0] l2p_t2_wsrc;
  logic              l2p_t2_out;
  logic              l2p_t2_out_src;
  logic [       1:0] l2p_t2_out_dest;
  logic [       3:0] l2p_t2_out_tag;
  logic [LINE_W-1:0] l2m_t2_fill_data;
  logic [LINE_W-1:0] l2m_t2_wbb_data;
  logic [LINE_W-1:0] l2u_t2_wb_data;
  logic [LINE_W-1:0] l2u_t2_ans_data;
  logic              l2r_en_clkgate;
  logic              l2r_force_on;
  logic              l2d_d2_valid;
  logic [       1:0] l2d_d2_dest;
  logic [       3:0] l2d_d2_tag;
  logic [LINE_W-1:0] l2d_d2_data;
  logic [GROUPS-1:0] l2d_group_gated;

  initial clk = 1'b0;
  always #1.25 clk = ~clk;

  grf_l2_data u_dut (.*);

  // --------------------------------------------------------------------------
  // Model
  // --------------------------------------------------------------------------

  typedef struct {
    int                due;
    logic [1:0]        dest;
    logic [3:0]        tag;
    logic [LINE_W-1:0] data;
  } delivery_t;

  logic      [LINE_W-1:0] m_line            [int];  // by {way, set}
  int                     m_written         [     $];
  delivery_t              m_due             [     $];
  int                     m_last_wake       [GROUPS];
  bit                     m_gated           [GROUPS];

  int                     cycle;
  int                     errors;
  int                     checks;
  int                     edges_while_gated;
  int                     gated_cycles;

  op_t                    op_t1;
  op_t                    op_t2;
  op_t                    next_q            [     $];

  // Knobs
  int                     idle_pct;
  int                     burst_len;
  int                     hot_sets;

  function automatic void fail(string message);
    errors++;
    $error("cycle %0d: %s", cycle, message);
  endfunction

  function automatic int line_key(logic [9:0] set, logic [2:0] way);
    return {way, set};
  endfunction

  function automatic logic [LINE_W-1:0] random_line();
    logic [LINE_W-1:0] line;
    for (int word = 0; word < LINE_W / 32; word++) line[word*32+:32] = $urandom;
    return line;
  endfunction

  function automatic logic [LINE_W-1:0] source_line(logic [1:0] wsrc);
    case (wsrc)
      WSRC_FILL: return l2m_t2_fill_data;
      WSRC_WB:   return l2u_t2_wb_data;
      WSRC_ANS:  return l2u_t2_ans_data;
      default:   return l2m_t2_wbb_data;
    endcase
  endfunction

  function automatic op_t idle_op();
    op_t op;
    op.kind        = OP_IDLE;
    op.set         = '0;
    op.way         = '0;
    op.wsrc        = '0;
    op.dest        = '0;
    op.tag         = '0;
    op.spare_wake  = 0;
    op.spare_group = '0;
    return op;
  endfunction

  // A group's clock closes from the 18th cycle after a wake in t1
  function automatic void model_gates();
    for (int group = 0; group < GROUPS; group++) begin
      m_gated[group] = l2r_en_clkgate && !l2r_force_on && (cycle - m_last_wake[group] >= IDLE_GATE + 2);
    end
  endfunction

  function automatic void model_reset();
    m_due.delete();
    for (int group = 0; group < GROUPS; group++) m_last_wake[group] = cycle - 2;
  endfunction

  // --------------------------------------------------------------------------
  // Pipe model with one op in t1 and one in t2 each cycle
  // --------------------------------------------------------------------------

  function automatic void drive_t2(op_t op);
    bit access = op.kind inside {OP_READ, OP_WRITE, OP_FILL};
    l2p_t2_acc      = access;
    l2p_t2_acc_set  = access ? op.set : 10'($urandom);
    l2p_t2_acc_way  = access ? op.way : 3'($urandom);
    l2p_t2_wr       = op.kind inside {OP_WRITE, OP_FILL};
    l2p_t2_wsrc     = op.wsrc;
    l2p_t2_out      = op.kind inside {OP_READ, OP_FILL, OP_SOURCE};
    l2p_t2_out_src  = op.kind inside {OP_FILL, OP_SOURCE};
    l2p_t2_out_dest = op.dest;
    l2p_t2_out_tag  = op.tag;
  endfunction

  function automatic void drive_t1(op_t op);
    l2p_t1_group_use = '0;
    if (op.kind inside {OP_READ, OP_WRITE, OP_FILL}) l2p_t1_group_use[op.set[9:8]] = 1'b1;
    if (op.spare_wake) l2p_t1_group_use[op.spare_group] = 1'b1;
  endfunction

  function automatic void model_t2(op_t op);
    int key = line_key(op.set, op.way);
    delivery_t delivery;
    logic [LINE_W-1:0] source = source_line(op.wsrc);

    delivery.due  = cycle + 2;
    delivery.dest = op.dest;
    delivery.tag  = op.tag;
    case (op.kind)
      OP_READ: begin
        delivery.data = m_line[key];
        m_due.push_back(delivery);
      end
      OP_WRITE, OP_FILL: begin
        if (!m_line.exists(key)) m_written.push_back(key);
        m_line[key] = source;
        if (op.kind == OP_FILL) begin
          delivery.data = source;
          m_due.push_back(delivery);
        end
      end
      OP_SOURCE: begin
        delivery.data = source;
        m_due.push_back(delivery);
      end
      default: ;
    endcase
  endfunction

  function automatic void check_outputs();
    delivery_t delivery;
    if (m_due.size() != 0 && m_due[0].due == cycle) begin
      delivery = m_due.pop_front();
      checks++;
      if (l2d_d2_valid !== 1'b1) begin
        fail("line not delivered");
      end else if (l2d_d2_dest !== delivery.dest || l2d_d2_tag !== delivery.tag) begin
        fail($sformatf(
             "delivered to %0d tag %0d, expected %0d tag %0d",
             l2d_d2_dest,
             l2d_d2_tag,
             delivery.dest,
             delivery.tag
             ));
      end else if (l2d_d2_data !== delivery.data) begin
        fail($sformatf("line %h, expected %h", l2d_d2_data, delivery.data));
      end
    end else if (l2d_d2_valid !== 1'b0) begin
      fail("delivery without an op");
    end
    for (int group = 0; group < GROUPS; group++) begin
      if (l2d_group_gated[group] !== m_gated[group]) begin
        fail($sformatf(
             "group %0d gated %b, expected %b", group, l2d_group_gated[group], m_gated[group]));
      end
      if (m_gated[group]) gated_cycles++;
    end
  endfunction

  always @(negedge clk) begin
    op_t next;
    if (!rst_n) begin
      op_t1 = idle_op();
      op_t2 = idle_op();
      drive_t1(op_t1);
      drive_t2(op_t2);
    end else begin
      model_gates();
      check_outputs();

      // Source lines of this t2, then the ops
      l2m_t2_fill_data = random_line();
      l2m_t2_wbb_data  = random_line();
      l2u_t2_wb_data   = random_line();
      l2u_t2_ans_data  = random_line();
      op_t2            = op_t1;
      op_t1            = next_q.size() != 0 ? next_q.pop_front() : idle_op();
      drive_t2(op_t2);
      drive_t1(op_t1);
      model_t2(op_t2);
      for (int group = 0; group < GROUPS; group++) begin
        if (l2p_t1_group_use[group]) m_last_wake[group] = cycle;
      end
    end
  end

  always @(posedge clk) cycle++;

  // Each gated clock must stay still while its group is gated
  for (genvar group = 0; group < GROUPS; group++) begin : g_clock_check
    always @(posedge u_dut.g_group[group].u_group.clk_group) begin
      if (rst_n && m_gated[group]) begin
        edges_while_gated++;
        fail($sformatf("clock of gated group %0d ticked", group));
      end
    end
  end

  // --------------------------------------------------------------------------
  // Op generation
  // --------------------------------------------------------------------------

  logic [9:0] hot[8];

  function automatic logic [9:0] pick_set();
    if (($urandom % 100) < hot_sets) return hot[$urandom%8];
    return 10'($urandom);
  endfunction

  function automatic op_t random_op();
    op_t op = idle_op();
    int  roll = int'($urandom % 100);
    int  key;
    op.set         = pick_set();
    op.way         = 3'($urandom);
    op.wsrc        = 2'($urandom);
    op.dest        = 2'($urandom);
    op.tag         = 4'($urandom);
    op.spare_wake  = ($urandom % 10) == 0;
    op.spare_group = 2'($urandom);
    if (roll < 40 && m_written.size() != 0) begin
      op.kind = OP_READ;
      key     = m_written[$urandom%m_written.size()];
      op.set  = key[9:0];
      op.way  = key[12:10];
    end else if (roll < 70) begin
      op.kind = OP_WRITE;
    end else if (roll < 85) begin
      op.kind = OP_FILL;
      op.wsrc = WSRC_FILL;
      op.dest = DEST_UP;
    end else begin
      op.kind = OP_SOURCE;
    end
    return op;
  endfunction

  task automatic wait_ops();
    while (next_q.size() != 0) @(posedge clk);
    repeat (3) @(posedge clk);
  endtask

  task automatic run_random(int ops);
    int left = ops;
    while (left > 0) begin
      // Bursts of back-to-back ops between idle stretches
      int burst = 1 + int'($urandom % burst_len);
      for (int n = 0; n < burst && left > 0; n++, left--) next_q.push_back(random_op());
      if (($urandom % 100) < idle_pct) begin
        repeat ($urandom % (2 * IDLE_GATE + 8)) next_q.push_back(idle_op());
      end
      while (next_q.size() > 8) @(posedge clk);
      if (($urandom % 200) == 0) l2r_en_clkgate = ~l2r_en_clkgate;
      if (($urandom % 300) == 0) l2r_force_on = ~l2r_force_on;
      if (($urandom % 100) == 0) hot_sets = int'($urandom % 100);
    end
    wait_ops();
  endtask

  // --------------------------------------------------------------------------
  // Directed cases
  // --------------------------------------------------------------------------

  function automatic op_t make_op(op_kind_t kind, logic [9:0] set, logic [2:0] way,
                                  logic [1:0] wsrc = WSRC_WB, logic [1:0] dest = DEST_UP,
                                  logic [3:0] tag = 4'd0);
    op_t op = idle_op();
    op.kind = kind;
    op.set  = set;
    op.way  = way;
    op.wsrc = wsrc;
    op.dest = dest;
    op.tag  = tag;
    return op;
  endfunction

  // Every way of one set in each group, written and read back to back
  task automatic test_ways();
    for (int group = 0; group < GROUPS; group++) begin
      for (int way = 0; way < WAYS; way++) begin
        next_q.push_back(make_op(OP_WRITE, {2'(group), 8'(37 * group + 5)}, 3'(way), 2'(way)));
      end
    end
    for (int group = 0; group < GROUPS; group++) begin
      for (int way = 0; way < WAYS; way++) begin
        next_q.push_back(
            make_op(
            OP_READ, {2'(group), 8'(37 * group + 5)}, 3'(way), WSRC_WB, 2'(way), 4'(group * 4 + way)
            ));
      end
    end
    wait_ops();
  endtask

  // Write, read of the same macro in the next cycle, and every delivery kind
  task automatic test_neighbours();
    for (int n = 0; n < 16; n++) begin
      logic [9:0] set = 10'($urandom);
      logic [2:0] way = 3'($urandom);
      next_q.push_back(make_op(OP_WRITE, set, way, 2'(n)));
      next_q.push_back(make_op(OP_READ, set, way, WSRC_WB, 2'(n), 4'(n)));
      next_q.push_back(make_op(OP_FILL, set ^ 10'h100, way, WSRC_FILL, DEST_UP, 4'(n)));
      next_q.push_back(make_op(OP_READ, set ^ 10'h100, way, WSRC_WB, 2'(n + 1), 4'(n)));
      next_q.push_back(make_op(OP_SOURCE, set, way, 2'(n + 2), 2'(n + 3), 4'(15 - n)));
      next_q.push_back(make_op(OP_READ, set, way, WSRC_WB, 2'(n + 2), 4'(n)));
    end
    wait_ops();
  endtask

  // Gates close after the idle time, and the first access after opens them in time
  task automatic test_gating();
    l2r_en_clkgate = 1'b1;
    l2r_force_on   = 1'b0;
    repeat (IDLE_GATE + 6) @(posedge clk);
    if (l2d_group_gated !== '1) fail("groups not gated after the idle time");
    for (int group = 0; group < GROUPS; group++) begin
      next_q.push_back(
          make_op(OP_READ, {2'(group), 8'(37 * group + 5)}, 3'(group), WSRC_WB, DEST_UP, 4'(group)
          ));
      repeat (IDLE_GATE + 1) next_q.push_back(idle_op());
    end
    wait_ops();

    // No gate closes while gating is off or the clocks are forced on
    l2r_en_clkgate = 1'b0;
    repeat (IDLE_GATE + 6) @(posedge clk);
    if (l2d_group_gated !== '0) fail("group gated with gating off");
    l2r_en_clkgate = 1'b1;
    l2r_force_on   = 1'b1;
    repeat (IDLE_GATE + 6) @(posedge clk);
    if (l2d_group_gated !== '0) fail("group gated with the clocks forced on");
    l2r_force_on = 1'b0;
    repeat (2) @(posedge clk);
  endtask

  // Reset lands between ops; the macros keep what was written
  task automatic test_reset_in_traffic();
    for (int n = 0; n < 30; n++) next_q.push_back(random_op());
    repeat (12) @(posedge clk);
    #0.6;
    rst_n = 1'b0;
    next_q.delete();
    model_reset();
    repeat (3) @(posedge clk);
    #0.3;
    rst_n = 1'b1;
    model_reset();
    foreach (m_written[index]) begin
      if (index % 5 == 0) begin
        next_q.push_back(make_op(OP_READ, m_written[index][9:0], m_written[index][12:10]));
      end
    end
    wait_ops();
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors            = 0;
    checks            = 0;
    cycle             = 0;
    edges_while_gated = 0;
    gated_cycles      = 0;
    idle_pct          = 20;
    burst_len         = 12;
    hot_sets          = 50;
    foreach (hot[index]) hot[index] = 10'($urandom);
    l2r_en_clkgate = 1'b1;
    l2r_force_on   = 1'b0;
    op_t1          = idle_op();
    op_t2          = idle_op();
    drive_t1(op_t1);
    drive_t2(op_t2);
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #0.3;
    rst_n = 1'b1;
    model_reset();

    test_ways();
    test_neighbours();
    test_gating();
    run_random(RANDOM_OPS / 2);
    test_reset_in_traffic();
    idle_pct = 50;
    run_random(RANDOM_OPS / 2);
    test_gating();

    $display("tb_grf_l2_data: %0d lines checked, %0d gated group cycles, %0d errors", checks,
             gated_cycles, errors);
    if (errors != 0 || checks == 0 || gated_cycles == 0) $fatal(1, "FAIL: %0d errors", errors);
    $display("PASS");
    $finish;
  end

endmodule
