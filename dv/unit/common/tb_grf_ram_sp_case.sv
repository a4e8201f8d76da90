// ============================================================================
// tb_grf_ram_sp_case.sv
// One RAM wrapper shape against an associative-array model
// ============================================================================

module tb_grf_ram_sp_case #(
    parameter int DEPTH = 16,
    parameter int WIDTH = 32,
    parameter int LANES = 1,
    parameter int SALT  = 0,
    parameter int OPS   = 4000
) (
    input  logic clk,
    output logic done,
    output int   errors,
    output int   checks
);

  localparam int ADDR_WIDTH = $clog2(DEPTH);
  localparam int LANE_WIDTH = WIDTH / LANES;
  localparam int HOT_SPAN = 8;

  logic                  ce;
  logic [     LANES-1:0] we;
  logic [ADDR_WIDTH-1:0] addr;
  logic [     WIDTH-1:0] wdata;
  logic [     WIDTH-1:0] rdata;

  grf_ram_sp #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH),
      .LANES(LANES)
  ) u_dut (
      .clk  (clk),
      .ce   (ce),
      .we   (we),
      .addr (addr),
      .wdata(wdata),
      .rdata(rdata)
  );

  // --------------------------------------------------------------------------
  // Reference model
  // --------------------------------------------------------------------------

  // Written bits of each address, and which bits have been written at all
  logic [WIDTH-1:0] model_data   [int];
  logic [WIDTH-1:0] model_known  [int];

  logic             read_pending;
  logic [WIDTH-1:0] read_expect;
  logic [WIDTH-1:0] read_known;
  int               read_addr;

  function automatic logic [WIDTH-1:0] lane_bits(logic [LANES-1:0] lanes);
    logic [WIDTH-1:0] bits;
    for (int lane = 0; lane < LANES; lane++) begin
      bits[lane*LANE_WIDTH+:LANE_WIDTH] = {LANE_WIDTH{lanes[lane]}};
    end
    return bits;
  endfunction

  task automatic model_write(int address, logic [LANES-1:0] lanes, logic [WIDTH-1:0] data);
    logic [WIDTH-1:0] bits;
    bits = lane_bits(lanes);
    if (!model_data.exists(address)) begin
      model_data[address]  = '0;
      model_known[address] = '0;
    end
    model_data[address]  = (model_data[address] & ~bits) | (data & bits);
    model_known[address] = model_known[address] | bits;
  endtask

  // --------------------------------------------------------------------------
  // Random source
  // --------------------------------------------------------------------------

  // xorshift64*, so that both simulators see the same sequence
  longint unsigned rng_state;

  function automatic longint unsigned rng_next();
    rng_state ^= rng_state >> 12;
    rng_state ^= rng_state << 25;
    rng_state ^= rng_state >> 27;
    return rng_state * 64'h2545_f491_4f6c_dd1d;
  endfunction

  function automatic int rng_below(int limit);
    return int'(rng_next() % longint'(limit));
  endfunction

  function automatic logic [WIDTH-1:0] rng_word();
    logic [WIDTH-1:0] word;
    for (int chunk = 0; chunk < WIDTH; chunk += 64) begin
      longint unsigned bits;
      bits = rng_next();
      for (int bit_index = 0; bit_index < 64 && chunk + bit_index < WIDTH; bit_index++) begin
        word[chunk+bit_index] = bits[bit_index];
      end
    end
    return word;
  endfunction

  // --------------------------------------------------------------------------
  // Stimulus and checking
  // --------------------------------------------------------------------------

  // Reads are checked on the falling edge after the access, and again on
  // every idle cycle after it, because read data must hold until the next
  // access.
  task automatic check_read();
    logic [WIDTH-1:0] diff;
    if (!read_pending) return;
    checks++;
    diff = (rdata ^ read_expect) & read_known;
    if (diff !== '0) begin
      errors++;
      if (errors <= 10) begin
        $display("%m: addr %0d read %h, expected %h (known %h)", read_addr, rdata, read_expect,
                 read_known);
      end
    end
  endtask

  // Idle cycles carry random controls, which the RAM must ignore
  task automatic drive_idle();
    ce    = 1'b0;
    we    = LANES'(rng_next());
    addr  = ADDR_WIDTH'(rng_below(DEPTH));
    wdata = rng_word();
  endtask

  task automatic drive_write(int address, logic [LANES-1:0] lanes, logic [WIDTH-1:0] data);
    ce           = 1'b1;
    we           = lanes;
    addr         = ADDR_WIDTH'(address);
    wdata        = data;
    read_pending = 1'b0;
    model_write(address, lanes, data);
  endtask

  task automatic drive_read(int address);
    ce    = 1'b1;
    we    = '0;
    addr  = ADDR_WIDTH'(address);
    wdata = rng_word();
    if (model_data.exists(address)) begin
      read_expect = model_data[address];
      read_known  = model_known[address];
    end else begin
      read_expect = '0;
      read_known  = '0;
    end
    read_addr    = address;
    read_pending = 1'b1;
  endtask

  function automatic logic [LANES-1:0] rng_lanes();
    logic [LANES-1:0] lanes;
    if (rng_below(2) == 0) return '1;
    do begin
      lanes = LANES'(rng_next());
    end while (lanes == '0);
    return lanes;
  endfunction

  initial begin
    longint unsigned seed;
    int              hot_base;

    done         = 1'b0;
    errors       = 0;
    checks       = 0;
    read_pending = 1'b0;
    drive_idle();

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rng_state = (seed + 64'(SALT)) * 64'h9e37_79b9_7f4a_7c15 | 64'h1;

    // Sweep: write every address, then read each back
    for (int address = 0; address < DEPTH; address++) begin
      @(negedge clk);
      drive_write(address, '1, rng_word());
    end
    for (int address = 0; address < DEPTH; address++) begin
      @(negedge clk);
      check_read();
      drive_read(address);
    end

    // Random mix, mostly around a moving hot window
    hot_base = 0;
    for (int op = 0; op < OPS; op++) begin
      int address;
      int kind;

      @(negedge clk);
      check_read();

      if (rng_below(64) == 0) hot_base = rng_below(DEPTH);
      if (rng_below(4) == 0) address = rng_below(DEPTH);
      else address = (hot_base + rng_below(HOT_SPAN)) % DEPTH;

      kind = rng_below(100);
      if (kind < 40) drive_read(address);
      else if (kind < 75) drive_write(address, rng_lanes(), rng_word());
      else drive_idle();
    end

    @(negedge clk);
    check_read();
    drive_idle();
    @(negedge clk);
    check_read();
    done = 1'b1;
  end

endmodule
