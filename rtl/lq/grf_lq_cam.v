// ============================================================================
// grf_lq_cam.v : load address CAM and same-line order matrix
// ============================================================================

module grf_lq_cam (
    clk,
    rst_n,
    regs_en_clkgate,
    core_ld_alloc_valid,
    core_ld_issue_valid,
    core_ld_issue_lq_idx,
    core_ld_issue_addr,
    core_ld_issue_size,
    core_ld_issue_signed,
    core_ld_issue_device,
    entry_valid,
    entry_issued,
    entry_unperf,
    entry_age,
    dp_lost_line,
    sq_st_issued_dw_addr,
    sq_st_issued_mask,
    entry_addr,
    entry_size,
    entry_signed,
    lost_hit,
    store_hit,
    same_line_block,
    lq_clk_gated
);

  `include "grf_params.vh"
  `include "grf_defs.vh"

  localparam integer ENTRIES = GRF_LQ_ENTRIES;
  localparam integer IDX_W = GRF_LQ_IDX_W;
  localparam integer PA_W = GRF_PA_W;
  localparam integer LINE_W = GRF_LINE_ADDR_W;
  localparam integer DW_W = GRF_DW_ADDR_W;
  localparam integer IDLE_W = 5;

  input clk;
  input rst_n;
  input regs_en_clkgate;

  input [1:0] core_ld_alloc_valid;
  input [1:0] core_ld_issue_valid;
  input [2*IDX_W-1:0] core_ld_issue_lq_idx;
  input [2*PA_W-1:0] core_ld_issue_addr;
  input [3:0] core_ld_issue_size;
  input [1:0] core_ld_issue_signed;
  input [1:0] core_ld_issue_device;

  input [ENTRIES-1:0] entry_valid;
  input [ENTRIES-1:0] entry_issued;
  input [ENTRIES-1:0] entry_unperf;
  input [ENTRIES*IDX_W-1:0] entry_age;

  input [LINE_W-1:0] dp_lost_line;
  input [DW_W-1:0] sq_st_issued_dw_addr;
  input [7:0] sq_st_issued_mask;

  output [ENTRIES*PA_W-1:0] entry_addr;
  output [ENTRIES*2-1:0] entry_size;
  output [ENTRIES-1:0] entry_signed;
  output [ENTRIES-1:0] lost_hit;
  output [ENTRIES-1:0] store_hit;
  output [ENTRIES-1:0] same_line_block;
  output reg lq_clk_gated;

  // --------------------------------------------------------------------------
  // Idle clock gate
  // --------------------------------------------------------------------------

  // The gated flops change only on an allocation or in the cycle after an
  // issue. The enable is taken from the issue and allocation inputs directly,
  // and the idle count keeps the gate open in the cycle after.
  localparam [IDLE_W-1:0] IDLE_LIMIT = GRF_IDLE_GATE_CYCLES[IDLE_W-1:0];

  reg  [IDLE_W-1:0] idle_q;
  wire              activity = |core_ld_issue_valid || |core_ld_alloc_valid;
  wire              gate_enable = activity || (idle_q < IDLE_LIMIT) || !regs_en_clkgate;
  wire              clk_cam;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idle_q       <= {IDLE_W{1'b0}};
      lq_clk_gated <= 1'b0;
    end else begin
      if (activity) idle_q <= {IDLE_W{1'b0}};
      else if (idle_q < IDLE_LIMIT) idle_q <= idle_q + 1'b1;
      lq_clk_gated <= !gate_enable;
    end
  end

  grf_clkgate u_clkgate (
      .clk        (clk),
      .enable     (gate_enable),
      .test_enable(1'b0),
      .clk_gated  (clk_cam)
  );

  // --------------------------------------------------------------------------
  // Issue registers
  // --------------------------------------------------------------------------

  // An issue is written into its entry one cycle after the port, together
  // with the entry state, from these registers. Nothing reads the row before
  // then but the store and line-loss compares of a load that went straight
  // into a pipe, which take the registered port instead.
  reg [1:0] write_valid_q;
  reg [IDX_W-1:0] write_idx_q[0:1];
  reg [PA_W-1:0] write_addr_q[0:1];
  reg [1:0] write_size_q[0:1];
  reg [1:0] write_signed_q;
  reg [1:0] write_device_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_valid_q <= 2'b00;
    end else begin
      write_valid_q <= core_ld_issue_valid;
    end
  end

  genvar port;
  genvar entry;
  genvar column;
  generate
    for (port = 0; port < 2; port = port + 1) begin : g_port
      always @(posedge clk) begin
        if (core_ld_issue_valid[port]) begin
          write_idx_q[port]    <= core_ld_issue_lq_idx[port*IDX_W+:IDX_W];
          write_addr_q[port]   <= core_ld_issue_addr[port*PA_W+:PA_W];
          write_size_q[port]   <= core_ld_issue_size[port*2+:2];
          write_signed_q[port] <= core_ld_issue_signed[port];
          write_device_q[port] <= core_ld_issue_device[port];
        end
      end
    end
  endgenerate

  wire [7:0] write_mask[0:1];
  wire [1:0] write_lost_hit;
  wire [1:0] write_store_hit;
  wire [ENTRIES-1:0] write_onehot[0:1];

  generate
    for (port = 0; port < 2; port = port + 1) begin : g_write
      reg [7:0] size_mask;

      always @(*) begin
        case (write_size_q[port])
          GRF_SIZE_B: size_mask = 8'h01;
          GRF_SIZE_H: size_mask = 8'h03;
          GRF_SIZE_W: size_mask = 8'h0F;
          default:    size_mask = 8'hFF;
        endcase
      end

      assign write_mask[port] = size_mask << write_addr_q[port][2:0];
      assign write_lost_hit[port] = !write_device_q[port] &&
                                    (write_addr_q[port][PA_W-1:GRF_LINE_OFF_W] == dp_lost_line);
      assign write_store_hit[port] = !write_device_q[port] &&
                                     (write_addr_q[port][PA_W-1:3] == sq_st_issued_dw_addr) &&
                                     |(write_mask[port] & sq_st_issued_mask);

      for (entry = 0; entry < ENTRIES; entry = entry + 1) begin : g_decode
        localparam [IDX_W-1:0] INDEX = entry;
        assign write_onehot[port][entry] = write_valid_q[port] && (write_idx_q[port] == INDEX);
      end
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Address storage
  // --------------------------------------------------------------------------

  reg [PA_W-1:0] addr_q[0:ENTRIES-1];
  reg [1:0] size_q[0:ENTRIES-1];
  reg [ENTRIES-1:0] signed_q;
  reg [ENTRIES-1:0] device_q;
  reg [7:0] mask_q[0:ENTRIES-1];

  generate
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin : g_store
      wire write_0 = write_onehot[0][entry];
      wire write_1 = write_onehot[1][entry];
      wire stored_lost_hit = !device_q[entry] &&
                             (addr_q[entry][PA_W-1:GRF_LINE_OFF_W] == dp_lost_line);
      wire stored_store_hit = !device_q[entry] && (addr_q[entry][PA_W-1:3] == sq_st_issued_dw_addr) &&
                              |(mask_q[entry] & sq_st_issued_mask);

      always @(posedge clk_cam) begin
        if (write_0 || write_1) begin
          addr_q[entry]   <= write_0 ? write_addr_q[0] : write_addr_q[1];
          size_q[entry]   <= write_0 ? write_size_q[0] : write_size_q[1];
          signed_q[entry] <= write_0 ? write_signed_q[0] : write_signed_q[1];
          device_q[entry] <= write_0 ? write_device_q[0] : write_device_q[1];
          mask_q[entry]   <= write_0 ? write_mask[0] : write_mask[1];
        end
      end

      assign entry_addr[entry*PA_W+:PA_W] = addr_q[entry];
      assign entry_size[entry*2+:2] = size_q[entry];
      assign entry_signed[entry] = signed_q[entry];
      assign lost_hit[entry] = write_0 ? write_lost_hit[0] :
                               write_1 ? write_lost_hit[1] : stored_lost_hit;
      assign store_hit[entry] = write_0 ? write_store_hit[0] :
                                write_1 ? write_store_hit[1] : stored_store_hit;
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Same-line search
  // --------------------------------------------------------------------------

  // The search runs one cycle after the issue, from the issue registers. A
  // load cannot perform before its s3, so its row is in place before any
  // completion reads it. Two loads issued in consecutive cycles are ordered
  // by the search of the later one, which finds the earlier one among the
  // issued entries.
  wire [1:0] search_valid_q = write_valid_q;
  wire [1:0] search_device_q = write_device_q;
  wire [IDX_W-1:0] search_idx_q[0:1];
  wire [LINE_W-1:0] search_line_q[0:1];

  assign search_idx_q[0]  = write_idx_q[0];
  assign search_idx_q[1]  = write_idx_q[1];
  assign search_line_q[0] = write_addr_q[0][PA_W-1:GRF_LINE_OFF_W];
  assign search_line_q[1] = write_addr_q[1][PA_W-1:GRF_LINE_OFF_W];

  wire [IDX_W-1:0] search_age[0:1];
  wire [ENTRIES-1:0] same_line[0:1];
  wire [ENTRIES-1:0] search_onehot[0:1];

  generate
    for (port = 0; port < 2; port = port + 1) begin : g_search
      assign search_age[port] = entry_age[search_idx_q[port]*IDX_W+:IDX_W];

      for (entry = 0; entry < ENTRIES; entry = entry + 1) begin : g_match
        localparam [IDX_W-1:0] INDEX = entry;
        assign same_line[port][entry] = entry_valid[entry] && entry_issued[entry] &&
                                        !device_q[entry] && !search_device_q[port] &&
                                        (addr_q[entry][PA_W-1:GRF_LINE_OFF_W] == search_line_q[port]);
        assign search_onehot[port][entry] = search_valid_q[port] && (search_idx_q[port] == INDEX);
      end
    end
  endgenerate

  wire cross_same = search_valid_q[0] && search_valid_q[1] && !search_device_q[0] &&
                    !search_device_q[1] && (search_line_q[0] == search_line_q[1]);
  wire port0_older = search_age[0] < search_age[1];

  // --------------------------------------------------------------------------
  // Same-line order matrix
  // --------------------------------------------------------------------------

  // Row r, column k set: k is an older load to the same line as r. A row is
  // written whole by the search of its load, and a column is cleared while
  // its entry is free, so that no bit of an earlier occupant survives. The
  // clock is open in the cycle of every allocation, so the clear is complete
  // when the entry is taken again.
  generate
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin : g_row
      wire [IDX_W-1:0] age = entry_age[entry*IDX_W+:IDX_W];
      wire [ENTRIES-1:0] row_write[0:1];
      wire [1:0] column_set;
      reg [ENTRIES-1:0] row_q;

      for (port = 0; port < 2; port = port + 1) begin : g_calc
        for (column = 0; column < ENTRIES; column = column + 1) begin : g_column
          wire [IDX_W-1:0] column_age = entry_age[column*IDX_W+:IDX_W];
          assign row_write[port][column] = same_line[port][column] && (column_age < search_age[port]);
        end
        assign column_set[port] = same_line[port][entry] && (search_age[port] < age);
      end

      wire [ENTRIES-1:0] cross_0 = (cross_same && !port0_older) ? search_onehot[1] : {ENTRIES{1'b0}};
      wire [ENTRIES-1:0] cross_1 = (cross_same && port0_older) ? search_onehot[0] : {ENTRIES{1'b0}};
      wire [ENTRIES-1:0] columns = ({ENTRIES{column_set[0]}} & search_onehot[0]) |
                                   ({ENTRIES{column_set[1]}} & search_onehot[1]);

      always @(posedge clk_cam or negedge rst_n) begin
        if (!rst_n) row_q <= {ENTRIES{1'b0}};
        else if (search_onehot[0][entry]) row_q <= row_write[0] | cross_0;
        else if (search_onehot[1][entry]) row_q <= row_write[1] | cross_1;
        else row_q <= (row_q & entry_valid) | columns;
      end

      assign same_line_block[entry] = |(row_q & entry_unperf);
    end
  endgenerate

endmodule
