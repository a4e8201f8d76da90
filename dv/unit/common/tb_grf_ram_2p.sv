// ============================================================================
// tb_grf_ram_2p.sv
// Two-port RAM wrapper test on the macro and flop shapes
// ============================================================================

module tb_grf_ram_2p;

  localparam int ACCESSES = 4000;

  logic clk;
  int   seed;
  int   errors;
  int   checks;

  initial clk = 1'b0;
  always #1.25 clk = ~clk;

  // --------------------------------------------------------------------------
  // Shapes
  // --------------------------------------------------------------------------

  localparam int MACRO_DEPTH = 128;
  localparam int MACRO_WIDTH = 64;
  localparam int FLOP_DEPTH = 16;
  localparam int FLOP_WIDTH = 32;

  logic                           macro_re;
  logic [$clog2(MACRO_DEPTH)-1:0] macro_raddr;
  logic [        MACRO_WIDTH-1:0] macro_rdata;
  logic                           macro_we;
  logic [$clog2(MACRO_DEPTH)-1:0] macro_waddr;
  logic [        MACRO_WIDTH-1:0] macro_wdata;
  logic                           flop_re;
  logic [ $clog2(FLOP_DEPTH)-1:0] flop_raddr;
  logic [         FLOP_WIDTH-1:0] flop_rdata;
  logic                           flop_we;
  logic [ $clog2(FLOP_DEPTH)-1:0] flop_waddr;
  logic [         FLOP_WIDTH-1:0] flop_wdata;

  grf_ram_2p #(
      .DEPTH(MACRO_DEPTH),
      .WIDTH(MACRO_WIDTH)
  ) u_macro (
      .clk  (clk),
      .re   (macro_re),
      .raddr(macro_raddr),
      .rdata(macro_rdata),
      .we   (macro_we),
      .waddr(macro_waddr),
      .wdata(macro_wdata)
  );

  grf_ram_2p #(
      .DEPTH(FLOP_DEPTH),
      .WIDTH(FLOP_WIDTH)
  ) u_flops (
      .clk  (clk),
      .re   (flop_re),
      .raddr(flop_raddr),
      .rdata(flop_rdata),
      .we   (flop_we),
      .waddr(flop_waddr),
      .wdata(flop_wdata)
  );

  // --------------------------------------------------------------------------
  // Reference contents and checks
  // --------------------------------------------------------------------------

  logic [MACRO_WIDTH-1:0] macro_model  [MACRO_DEPTH];
  bit                     macro_known  [MACRO_DEPTH];
  logic [ FLOP_WIDTH-1:0] flop_model   [ FLOP_DEPTH];
  bit                     flop_known   [ FLOP_DEPTH];

  // Expected read data one cycle after the read: unknown rows and reads of
  // the row being written are not compared
  bit                     macro_check;
  logic [MACRO_WIDTH-1:0] macro_expect;
  bit                     flop_check;
  logic [ FLOP_WIDTH-1:0] flop_expect;

  always @(posedge clk) begin
    if (macro_check) begin
      checks++;
      if (macro_rdata !== macro_expect) begin
        errors++;
        $error("macro read %h, expected %h", macro_rdata, macro_expect);
      end
    end
    if (flop_check) begin
      checks++;
      if (flop_rdata !== flop_expect) begin
        errors++;
        $error("flop read %h, expected %h", flop_rdata, flop_expect);
      end
    end
    macro_check <= macro_re && macro_known[macro_raddr] && !(macro_we && macro_waddr == macro_raddr);
    macro_expect <= macro_model[macro_raddr];
    flop_check <= flop_re && flop_known[flop_raddr] && !(flop_we && flop_waddr == flop_raddr);
    flop_expect <= flop_model[flop_raddr];
    if (macro_we) begin
      macro_model[macro_waddr] <= macro_wdata;
      macro_known[macro_waddr] <= 1'b1;
    end
    if (flop_we) begin
      flop_model[flop_waddr] <= flop_wdata;
      flop_known[flop_waddr] <= 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // Stimulus
  // --------------------------------------------------------------------------

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors = 0;
    checks = 0;
    macro_check = 0;
    flop_check = 0;
    for (int row = 0; row < MACRO_DEPTH; row++) macro_known[row] = 0;
    for (int row = 0; row < FLOP_DEPTH; row++) flop_known[row] = 0;
    macro_re = 0;
    macro_we = 0;
    flop_re  = 0;
    flop_we  = 0;

    for (int access = 0; access < ACCESSES; access ++) begin
      @(negedge clk);
      macro_re    = $urandom_range(1);
      macro_raddr = $urandom_range(MACRO_DEPTH - 1);
      macro_we    = $urandom_range(1);
      macro_waddr = (access % 7 == 0) ? macro_raddr : $urandom_range(MACRO_DEPTH - 1);
      macro_wdata = {$urandom, $urandom};
      flop_re     = $urandom_range(1);
      flop_raddr  = $urandom_range(FLOP_DEPTH - 1);
      flop_we     = $urandom_range(1);
      flop_waddr  = (access % 5 == 0) ? flop_raddr : $urandom_range(FLOP_DEPTH - 1);
      flop_wdata  = $urandom;
    end
    @(negedge clk);
    macro_re = 0;
    macro_we = 0;
    flop_re  = 0;
    flop_we  = 0;
    repeat (3) @(negedge clk);

    $display("tb_grf_ram_2p: %0d reads checked, %0d errors", checks, errors);
    if (errors != 0 || checks == 0) $fatal(1, "tb_grf_ram_2p: FAIL");
    $finish;
  end

endmodule
