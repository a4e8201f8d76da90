// ============================================================================
// tb_axi.svh
// AXI4 device model and APB register master
// ============================================================================

class tb_axi_knobs;
  int ready_pct = 70;  // percent of cycles a ready is high
  int lat_max   = 10;  // handshake to response
  int error_pct = 0;  // percent of responses SLVERR or DECERR
endclass

typedef struct {
  bit [43:0]       addr;
  int              size;
  longint unsigned data;
} tb_dev_write_t;

// ----------------------------------------------------------------------------
// Device
// ----------------------------------------------------------------------------

class tb_axi;

  int                      id;
  virtual tb_grf_if        vif;
  tb_rand                  rng;
  tb_axi_knobs             knobs;
  tb_core                  core;
  longint                  cycle;
  int                      errors;

  longint unsigned         mem[bit           [40:0]];
  tb_dev_write_t           expected     [$];

  // One access at a time
  bit                      busy;
  bit                      aw_done;
  bit                      w_done;
  bit               [43:0] aw_addr;
  int                      aw_size;
  bit               [63:0] w_data;
  bit               [ 7:0] w_strb;
  bit                      r_pending;
  longint                  r_cycle;
  bit               [63:0] r_data;
  bit               [ 1:0] r_resp;
  bit                      b_pending;
  longint                  b_cycle;
  bit               [ 1:0] b_resp;

  // Transfers a test keeps back, and the cycle of the last address and
  // data handshakes
  bit                      hold_writes;
  bit                      hold_reads;
  longint                  ar_taken;
  longint                  aw_taken;
  longint                  w_taken;

  // Counts
  int                      reads;
  int                      writes;
  int                      read_errors;
  int                      write_errors;

  function new(int id, virtual tb_grf_if vif, longint unsigned seed);
    this.id  = id;
    this.vif = vif;
    rng      = new(seed, 64'hA41 + id);
    knobs    = new();
  endfunction

  function void fail(string message);
    errors++;
    $error("axi %0d cycle %0d: %s", id, cycle, message);
  endfunction

  function longint unsigned read_dword(bit [43:0] addr);
    bit [40:0] index;
    index = addr[43:3];
    if (!mem.exists(index)) mem[index] = {index[31:0], ~index[31:0]} ^ 64'h5A5A_0000_A5A5_0000;
    return mem[index];
  endfunction

  function void expect_write(bit [43:0] addr, int size, longint unsigned data);
    tb_dev_write_t write;
    write.addr = addr;
    write.size = size;
    write.data = data;
    expected.push_back(write);
  endfunction

  function void reset();
    busy      = 1'b0;
    aw_done   = 1'b0;
    w_done    = 1'b0;
    r_pending = 1'b0;
    b_pending = 1'b0;
    expected.delete();
  endfunction

  function bit [1:0] response();
    if (!rng.chance(knobs.error_pct, 100)) return GRF_AXI_OKAY;
    return rng.chance(1, 2) ? GRF_AXI_SLVERR : GRF_AXI_DECERR;
  endfunction

  function void check_write();
    tb_dev_write_t       write;
    bit            [7:0] strb;
    if (expected.size() == 0) begin
      fail($sformatf("AXI write of %h with no committed device store waiting", aw_addr));
      return;
    end
    write = expected.pop_front();
    strb  = 8'((16'(1) << tb_size_bytes(write.size)) - 1) << write.addr[2:0];
    if (aw_addr != write.addr || aw_size != write.size) begin
      fail($sformatf(
           "AXI write to %h size %0d, the oldest committed device store is %h size %0d",
           aw_addr,
           aw_size,
           write.addr,
           write.size
           ));
    end
    if (w_strb != strb)
      fail($sformatf("WSTRB %b for a store of size %0d at %h", w_strb, write.size, write.addr));
    for (int b = 0; b < 8; b++) begin
      if (strb[b] && w_data[8*b+:8] != write.data[8*(b-int'(write.addr[2:0]))+:8]) begin
        fail($sformatf("AXI write data %h for store data %h at %h", w_data, write.data, write.addr
             ));
        break;
      end
    end
    for (int b = 0; b < 8; b++) begin
      if (w_strb[b]) begin
        longint unsigned value;
        value = read_dword(aw_addr);
        value[8*b+:8] = w_data[8*b+:8];
        mem[aw_addr[43:3]] = value;
      end
    end
  endfunction

  function void step();
    cycle++;
    vif.m_axi_awready = 1'b0;
    vif.m_axi_wready  = 1'b0;
    vif.m_axi_arready = 1'b0;
    vif.m_axi_bvalid  = 1'b0;
    vif.m_axi_bid     = '0;
    vif.m_axi_bresp   = '0;
    vif.m_axi_rvalid  = 1'b0;
    vif.m_axi_rid     = '0;
    vif.m_axi_rdata   = '0;
    vif.m_axi_rresp   = '0;
    vif.m_axi_rlast   = 1'b0;
    if (!vif.rst_n) begin
      reset();
      return;
    end

    // Read address
    if (vif.m_axi_arvalid && !hold_reads && rng.chance(knobs.ready_pct, 100)) begin
      vif.m_axi_arready = 1'b1;
      ar_taken          = cycle;
      if (busy) fail("AXI read address while another access is outstanding");
      if (vif.m_axi_arlen != 0) fail($sformatf("ARLEN %0d", vif.m_axi_arlen));
      if (vif.m_axi_arid != 0) fail($sformatf("ARID %0d", vif.m_axi_arid));
      if (vif.m_axi_araddr[2:0] + (1 << vif.m_axi_arsize) > 8) fail("AXI read crosses a dword");
      core.device_read(vif.m_axi_araddr, vif.m_axi_arsize);
      busy      = 1'b1;
      r_pending = 1'b1;
      r_cycle   = cycle + 1 + rng.range(0, knobs.lat_max);
      r_resp    = response();
      r_data    = (r_resp == GRF_AXI_OKAY) ? read_dword(vif.m_axi_araddr) : rng.next();
      reads++;
      read_errors += r_resp != GRF_AXI_OKAY;
    end

    // Write address and data
    if (vif.m_axi_awvalid && !aw_done && !hold_writes && rng.chance(knobs.ready_pct, 100)) begin
      vif.m_axi_awready = 1'b1;
      aw_taken          = cycle;
      if (busy && !w_done) fail("AXI write address while another access is outstanding");
      if (vif.m_axi_awlen != 0) fail($sformatf("AWLEN %0d", vif.m_axi_awlen));
      if (vif.m_axi_awid != 0) fail($sformatf("AWID %0d", vif.m_axi_awid));
      aw_done = 1'b1;
      aw_addr = vif.m_axi_awaddr;
      aw_size = vif.m_axi_awsize;
      busy    = 1'b1;
    end
    if (vif.m_axi_wvalid && !w_done && !hold_writes && rng.chance(knobs.ready_pct, 100)) begin
      vif.m_axi_wready = 1'b1;
      w_taken          = cycle;
      if (!vif.m_axi_wlast) fail("WLAST low on a single-beat burst");
      if (busy && !aw_done) fail("AXI write data while another access is outstanding");
      w_done = 1'b1;
      w_data = vif.m_axi_wdata;
      w_strb = vif.m_axi_wstrb;
      busy   = 1'b1;
    end
    if (aw_done && w_done && !b_pending) begin
      check_write();
      b_pending = 1'b1;
      b_cycle   = cycle + 1 + rng.range(0, knobs.lat_max);
      b_resp    = response();
      writes++;
      write_errors += b_resp != GRF_AXI_OKAY;
    end

    // Responses, held until taken
    if (r_pending && cycle >= r_cycle) begin
      vif.m_axi_rvalid = 1'b1;
      vif.m_axi_rdata  = r_data;
      vif.m_axi_rresp  = r_resp;
      vif.m_axi_rlast  = 1'b1;
      if (vif.m_axi_rready) begin
        core.device_read_data(r_data, r_resp != GRF_AXI_OKAY);
        r_pending = 1'b0;
        busy      = 1'b0;
      end
    end
    if (b_pending && cycle >= b_cycle) begin
      vif.m_axi_bvalid = 1'b1;
      vif.m_axi_bresp  = b_resp;
      if (vif.m_axi_bready) begin
        b_pending = 1'b0;
        aw_done   = 1'b0;
        w_done    = 1'b0;
        busy      = 1'b0;
      end
    end
  endfunction

endclass

// ----------------------------------------------------------------------------
// APB master
// ----------------------------------------------------------------------------

class tb_apb;

  int               id;
  virtual tb_grf_if vif;
  int               errors;
  semaphore         lock;

  function new(int id, virtual tb_grf_if vif);
    this.id  = id;
    this.vif = vif;
    lock     = new(1);
  endfunction

  function void idle();
    vif.apb_psel    = 1'b0;
    vif.apb_penable = 1'b0;
    vif.apb_pwrite  = 1'b0;
    vif.apb_paddr   = '0;
    vif.apb_pwdata  = '0;
  endfunction

  // Setup phase in one cycle, access phase in the next; the slave has no
  // wait states, so the result is read in the access phase.
  task access (bit write, bit [11:0] addr, bit [31:0] wdata, output bit [31:0] rdata,
               output bit slverr);
    @(negedge vif.clk);
    access_now(write, addr, wdata, rdata, slverr);
  endtask

  // Starts the setup phase at once, for a transfer in a given cycle. The
  // access phase begins at the next falling edge after a rising edge, so
  // that the slave samples the setup phase even when it starts just after a
  // rising edge.
  task access_now(bit write, bit [11:0] addr, bit [31:0] wdata, output bit [31:0] rdata,
                  output bit slverr);
    lock.get();
    vif.apb_psel    = 1'b1;
    vif.apb_penable = 1'b0;
    vif.apb_pwrite  = write;
    vif.apb_paddr   = addr;
    vif.apb_pwdata  = wdata;
    @(posedge vif.clk);
    @(negedge vif.clk);
    vif.apb_penable = 1'b1;
    #0.1;
    if (vif.apb_pready !== 1'b1) begin
      errors++;
      $error("apb %0d: PREADY low in the access phase of %s %h", id, write ? "write" : "read",
             addr);
    end
    rdata  = vif.apb_prdata;
    slverr = vif.apb_pslverr;
    @(negedge vif.clk);
    idle();
    lock.put();
  endtask

  task read(bit [11:0] addr, output bit [31:0] rdata, input bit expect_error = 1'b0);
    bit slverr;
    access (1'b0, addr, '0, rdata, slverr);
    if (slverr != expect_error) begin
      errors++;
      $error("apb %0d: read of %h gave PSLVERR %0d", id, addr, slverr);
    end
  endtask

  task write(bit [11:0] addr, bit [31:0] wdata, input bit expect_error = 1'b0);
    bit [31:0] rdata;
    bit        slverr;
    access (1'b1, addr, wdata, rdata, slverr);
    if (slverr != expect_error) begin
      errors++;
      $error("apb %0d: write of %h gave PSLVERR %0d", id, addr, slverr);
    end
  endtask

  task read_counter(int index, output longint unsigned value);
    bit [31:0] low;
    bit [31:0] high;
    read(GRF_REG_CNT_BASE + 12'(8 * index), low);
    read(GRF_REG_CNT_BASE + 12'(8 * index + 4), high);
    value = {high[15:0], low};
  endtask

endclass
