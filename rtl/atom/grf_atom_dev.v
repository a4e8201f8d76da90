// ============================================================================
// grf_atom_dev.v : device queue and AXI4 master
// ============================================================================

module grf_atom_dev (
    clk,
    rst_n,
    coh_resv_ok,
    sb_ssn_oldest,
    sb_ssn_any,
    st_valid,
    st_idx,
    st_addr,
    st_size,
    st_data,
    st_ssn,
    st_ready,
    st_done_valid,
    st_done_idx,
    st_open,
    lq_dev_valid,
    lq_dev_idx,
    lq_dev_addr,
    lq_dev_size,
    lq_dev_signed,
    lq_dev_rob,
    lq_dev_ptr,
    atom_dev_ready,
    atom_dev_done_valid,
    atom_dev_done_idx,
    atom_dev_done_exc,
    atom_ld_data_valid,
    atom_ld_data_rob,
    atom_ld_data_idx,
    atom_ld_data,
    dp_atom_ld_ready,
    atom_err_dev_valid,
    atom_err_dev_addr,
    m_axi_awid,
    m_axi_awaddr,
    m_axi_awlen,
    m_axi_awsize,
    m_axi_awburst,
    m_axi_awlock,
    m_axi_awcache,
    m_axi_awprot,
    m_axi_awqos,
    m_axi_awvalid,
    m_axi_awready,
    m_axi_wdata,
    m_axi_wstrb,
    m_axi_wlast,
    m_axi_wvalid,
    m_axi_wready,
    m_axi_bid,
    m_axi_bresp,
    m_axi_bvalid,
    m_axi_bready,
    m_axi_arid,
    m_axi_araddr,
    m_axi_arlen,
    m_axi_arsize,
    m_axi_arburst,
    m_axi_arlock,
    m_axi_arcache,
    m_axi_arprot,
    m_axi_arqos,
    m_axi_arvalid,
    m_axi_arready,
    m_axi_rid,
    m_axi_rdata,
    m_axi_rresp,
    m_axi_rlast,
    m_axi_rvalid,
    m_axi_rready
);

  `include "grf_params.vh"
  `include "grf_defs.vh"

  localparam integer AW = GRF_PA_W;
  localparam integer XW = GRF_DATA_W;
  localparam integer SW = GRF_SSN_W;
  localparam integer RW = GRF_ROB_TAG_W;
  localparam integer SQW = GRF_SQ_IDX_W;
  localparam integer LQW = GRF_LQ_IDX_W;
  localparam integer IDW = GRF_AXI_ID_W;
  localparam integer OPW = (SQW > LQW) ? SQW : LQW;
  localparam integer DEPTH = GRF_DEVQ_ENTRIES;
  localparam integer PW = (DEPTH > 4) ? 3 : (DEPTH > 2) ? 2 : 1;
  localparam integer CW = PW + 1;
  localparam [CW-1:0] DEPTH_COUNT = DEPTH[CW-1:0];

  // Engine states
  localparam [2:0] E_IDLE = 3'd0;
  localparam [2:0] E_WRITE = 3'd1;
  localparam [2:0] E_READ = 3'd2;
  localparam [2:0] E_DATA = 3'd3;

  // Fixed AXI attributes: single INCR beats, device non-bufferable
  localparam [1:0] BURST_INCR = 2'b01;

  input clk;
  input rst_n;

  input coh_resv_ok;
  input [SW-1:0] sb_ssn_oldest;
  input sb_ssn_any;

  // device stores from the SQ
  input st_valid;
  input [SQW-1:0] st_idx;
  input [AW-1:0] st_addr;
  input [1:0] st_size;
  input [XW-1:0] st_data;
  input [SW-1:0] st_ssn;
  output st_ready;
  output reg st_done_valid;
  output reg [SQW-1:0] st_done_idx;
  output st_open;

  // device loads from the LQ
  input lq_dev_valid;
  input [LQW-1:0] lq_dev_idx;
  input [AW-1:0] lq_dev_addr;
  input [1:0] lq_dev_size;
  input lq_dev_signed;
  input [RW-1:0] lq_dev_rob;
  input [SW-1:0] lq_dev_ptr;
  output atom_dev_ready;
  output reg atom_dev_done_valid;
  output reg [LQW-1:0] atom_dev_done_idx;
  output reg [1:0] atom_dev_done_exc;
  output reg atom_ld_data_valid;
  output reg [RW-1:0] atom_ld_data_rob;
  output reg [LQW-1:0] atom_ld_data_idx;
  output reg [XW-1:0] atom_ld_data;
  input dp_atom_ld_ready;

  // device store errors
  output reg atom_err_dev_valid;
  output reg [AW-1:0] atom_err_dev_addr;

  // AXI4 master
  output [IDW-1:0] m_axi_awid;
  output reg [AW-1:0] m_axi_awaddr;
  output [7:0] m_axi_awlen;
  output reg [2:0] m_axi_awsize;
  output [1:0] m_axi_awburst;
  output m_axi_awlock;
  output [3:0] m_axi_awcache;
  output [2:0] m_axi_awprot;
  output [3:0] m_axi_awqos;
  output reg m_axi_awvalid;
  input m_axi_awready;
  output reg [XW-1:0] m_axi_wdata;
  output reg [7:0] m_axi_wstrb;
  output m_axi_wlast;
  output reg m_axi_wvalid;
  input m_axi_wready;
  input [IDW-1:0] m_axi_bid;
  input [1:0] m_axi_bresp;
  input m_axi_bvalid;
  output reg m_axi_bready;
  output [IDW-1:0] m_axi_arid;
  output reg [AW-1:0] m_axi_araddr;
  output [7:0] m_axi_arlen;
  output reg [2:0] m_axi_arsize;
  output [1:0] m_axi_arburst;
  output m_axi_arlock;
  output [3:0] m_axi_arcache;
  output [2:0] m_axi_arprot;
  output [3:0] m_axi_arqos;
  output reg m_axi_arvalid;
  input m_axi_arready;
  input [IDW-1:0] m_axi_rid;
  input [XW-1:0] m_axi_rdata;
  input [1:0] m_axi_rresp;
  input m_axi_rlast;
  input m_axi_rvalid;
  output reg m_axi_rready;

  // --------------------------------------------------------------------------
  // Admission
  // --------------------------------------------------------------------------

  reg [CW-1:0] count_q;
  wire room = (count_q != DEPTH_COUNT);

  // A device store goes out only once every older store is written, so that
  // a fence from memory to device order holds. Its SSN completes on entry,
  // so it enters only while grf_coh holds the answer reservation.
  wire st_oldest = ~sb_ssn_any | (sb_ssn_oldest == st_ssn);
  wire [SW-1:0] ptr_distance = lq_dev_ptr - sb_ssn_oldest;
  wire ld_older_done = ~sb_ssn_any | ptr_distance[SW-1];

  assign st_ready = room & st_oldest & coh_resv_ok;
  wire st_push = st_valid & st_ready;
  assign atom_dev_ready = room & ~st_push & ld_older_done;
  wire ld_push = lq_dev_valid & atom_dev_ready;
  wire push = st_push | ld_push;

  // --------------------------------------------------------------------------
  // Queue
  // --------------------------------------------------------------------------

  reg [PW-1:0] head_q;
  reg [PW-1:0] tail_q;
  reg [DEPTH-1:0] load_q;
  reg [AW-1:0] addr_q[0:DEPTH-1];
  reg [1:0] size_q[0:DEPTH-1];
  reg [DEPTH-1:0] signed_q;
  reg [XW-1:0] data_q[0:DEPTH-1];
  reg [OPW-1:0] idx_q[0:DEPTH-1];
  reg [RW-1:0] rob_q[0:DEPTH-1];

  reg [2:0] engine_q;
  wire pop = (engine_q == E_IDLE) & (count_q != {CW{1'b0}});

  integer slot;
  always @(posedge clk) begin
    for (slot = 0; slot < DEPTH; slot = slot + 1) begin
      if (push & (tail_q == slot[PW-1:0])) begin
        load_q[slot] <= ~st_push;
        addr_q[slot] <= st_push ? st_addr : lq_dev_addr;
        size_q[slot] <= st_push ? st_size : lq_dev_size;
        signed_q[slot] <= ~st_push & lq_dev_signed;
        data_q[slot] <= st_data;
        idx_q[slot]    <= st_push ? {{(OPW - SQW) {1'b0}}, st_idx} :
            {{(OPW - LQW) {1'b0}}, lq_dev_idx};
        rob_q[slot] <= lq_dev_rob;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q        <= {PW{1'b0}};
      tail_q        <= {PW{1'b0}};
      count_q       <= {CW{1'b0}};
      st_done_valid <= 1'b0;
      st_done_idx   <= {SQW{1'b0}};
    end else begin
      if (push) tail_q <= (tail_q == DEPTH[PW-1:0] - 1'b1) ? {PW{1'b0}} : tail_q + 1'b1;
      if (pop) head_q <= (head_q == DEPTH[PW-1:0] - 1'b1) ? {PW{1'b0}} : head_q + 1'b1;
      count_q       <= count_q + {{(CW - 1) {1'b0}}, push} - {{(CW - 1) {1'b0}}, pop};
      st_done_valid <= st_push;
      if (st_push) st_done_idx <= st_idx;
    end
  end

  // --------------------------------------------------------------------------
  // Head access
  // --------------------------------------------------------------------------

  wire head_load = load_q[head_q];
  wire [AW-1:0] head_addr = addr_q[head_q];
  wire [1:0] head_size = size_q[head_q];
  wire [2:0] head_offset = head_addr[2:0];

  reg [7:0] size_mask;
  always @(*) begin
    case (head_size)
      GRF_SIZE_B: size_mask = 8'h01;
      GRF_SIZE_H: size_mask = 8'h03;
      GRF_SIZE_W: size_mask = 8'h0F;
      default:    size_mask = 8'hFF;
    endcase
  end

  // --------------------------------------------------------------------------
  // Engine, one access at a time
  // --------------------------------------------------------------------------

  reg cur_signed_q;
  reg [1:0] cur_size_q;
  reg [2:0] cur_offset_q;

  wire aw_fire = m_axi_awvalid & m_axi_awready;
  wire w_fire = m_axi_wvalid & m_axi_wready;
  wire b_fire = m_axi_bvalid & m_axi_bready;
  wire ar_fire = m_axi_arvalid & m_axi_arready;
  wire r_fire = m_axi_rvalid & m_axi_rready;
  wire data_fire = atom_ld_data_valid & dp_atom_ld_ready;
  wire b_error = m_axi_bresp[1];
  wire r_error = m_axi_rresp[1];

  // Single beats with ID 0: the IDs, LAST and the OKAY/EXOKAY bit carry nothing
  wire unused_axi = &{m_axi_bid, m_axi_bresp[0], m_axi_rid, m_axi_rresp[0], m_axi_rlast};

  // Load data, aligned and extended
  wire [XW-1:0] r_shifted = m_axi_rdata >> {cur_offset_q, 3'b000};
  reg [XW-1:0] r_value;
  always @(*) begin
    case (cur_size_q)
      GRF_SIZE_B: r_value = {{(XW - 8) {cur_signed_q & r_shifted[7]}}, r_shifted[7:0]};
      GRF_SIZE_H: r_value = {{(XW - 16) {cur_signed_q & r_shifted[15]}}, r_shifted[15:0]};
      GRF_SIZE_W: r_value = {{(XW - 32) {cur_signed_q & r_shifted[31]}}, r_shifted[31:0]};
      default:    r_value = r_shifted;
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      engine_q            <= E_IDLE;
      m_axi_awvalid       <= 1'b0;
      m_axi_wvalid        <= 1'b0;
      m_axi_bready        <= 1'b0;
      m_axi_arvalid       <= 1'b0;
      m_axi_rready        <= 1'b0;
      atom_ld_data_valid  <= 1'b0;
      atom_dev_done_valid <= 1'b0;
      atom_dev_done_idx   <= {LQW{1'b0}};
      atom_dev_done_exc   <= GRF_EXC_NONE;
      atom_err_dev_valid  <= 1'b0;
      atom_err_dev_addr   <= {AW{1'b0}};
    end else begin
      atom_dev_done_valid <= 1'b0;
      atom_err_dev_valid  <= 1'b0;
      case (engine_q)
        E_IDLE: begin
          if (pop) begin
            if (head_load) begin
              engine_q      <= E_READ;
              m_axi_arvalid <= 1'b1;
              m_axi_rready  <= 1'b1;
            end else begin
              engine_q      <= E_WRITE;
              m_axi_awvalid <= 1'b1;
              m_axi_wvalid  <= 1'b1;
              m_axi_bready  <= 1'b1;
            end
          end
        end
        E_WRITE: begin
          if (aw_fire) m_axi_awvalid <= 1'b0;
          if (w_fire) m_axi_wvalid <= 1'b0;
          if (b_fire) begin
            engine_q           <= E_IDLE;
            m_axi_bready       <= 1'b0;
            atom_err_dev_valid <= b_error;
            atom_err_dev_addr  <= m_axi_awaddr;
          end
        end
        E_READ: begin
          if (ar_fire) m_axi_arvalid <= 1'b0;
          if (r_fire) begin
            m_axi_rready <= 1'b0;
            if (r_error) begin
              engine_q            <= E_IDLE;
              atom_dev_done_valid <= 1'b1;
              atom_dev_done_idx   <= atom_ld_data_idx;
              atom_dev_done_exc   <= GRF_EXC_ACCESS;
            end else begin
              engine_q           <= E_DATA;
              atom_ld_data_valid <= 1'b1;
            end
          end
        end
        E_DATA: begin
          if (data_fire) begin
            engine_q            <= E_IDLE;
            atom_ld_data_valid  <= 1'b0;
            atom_dev_done_valid <= 1'b1;
            atom_dev_done_idx   <= atom_ld_data_idx;
            atom_dev_done_exc   <= GRF_EXC_NONE;
          end
        end
        default: engine_q <= E_IDLE;
      endcase
    end
  end

  // --------------------------------------------------------------------------
  // Stores awaiting their write response
  // --------------------------------------------------------------------------

  // The flag falls only while grf_coh holds the answer reservation, because
  // its fall can complete a fence at the SQ head.
  reg [CW-1:0] st_count_q;
  reg st_open_q;
  wire [CW-1:0] st_count_next = st_count_q + {{(CW - 1) {1'b0}}, st_push} -
      {{(CW - 1) {1'b0}}, b_fire};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      st_count_q <= {CW{1'b0}};
      st_open_q  <= 1'b0;
    end else begin
      st_count_q <= st_count_next;
      st_open_q  <= (st_count_next != {CW{1'b0}}) | (st_open_q & ~coh_resv_ok);
    end
  end

  assign st_open = st_open_q;

  // Access registers
  always @(posedge clk) begin
    if (pop) begin
      m_axi_awaddr     <= head_addr;
      m_axi_awsize     <= {1'b0, head_size};
      m_axi_wdata      <= data_q[head_q] << {head_offset, 3'b000};
      m_axi_wstrb      <= size_mask << head_offset;
      m_axi_araddr     <= head_addr;
      m_axi_arsize     <= {1'b0, head_size};
      cur_signed_q     <= signed_q[head_q];
      cur_size_q       <= head_size;
      cur_offset_q     <= head_offset;
      atom_ld_data_rob <= rob_q[head_q];
      atom_ld_data_idx <= idx_q[head_q][LQW-1:0];
    end
    if (r_fire) begin
      atom_ld_data <= r_value;
    end
  end

  assign m_axi_awid    = {IDW{1'b0}};
  assign m_axi_awlen   = 8'd0;
  assign m_axi_awburst = BURST_INCR;
  assign m_axi_awlock  = 1'b0;
  assign m_axi_awcache = 4'b0000;
  assign m_axi_awprot  = 3'b000;
  assign m_axi_awqos   = 4'd0;
  assign m_axi_wlast   = 1'b1;
  assign m_axi_arid    = {IDW{1'b0}};
  assign m_axi_arlen   = 8'd0;
  assign m_axi_arburst = BURST_INCR;
  assign m_axi_arlock  = 1'b0;
  assign m_axi_arcache = 4'b0000;
  assign m_axi_arprot  = 3'b000;
  assign m_axi_arqos   = 4'd0;

endmodule
