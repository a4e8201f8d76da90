// ============================================================================
// grf_atom_sva.sv : bound checker for grf_atom
// ============================================================================

module grf_atom_sva (
    input logic        clk,
    input logic        rst_n,
    input logic [ 1:0] regs_mode_active,
    input logic        regs_mode_pending,
    input logic        sq_atom_valid,
    input logic        sq_atom_device,
    input logic [ 7:0] sq_atom_ssn,
    input logic        atom_sq_ready,
    input logic        atom_done_valid,
    input logic        atom_cpl_valid,
    input logic [ 7:0] atom_cpl_rob,
    input logic [ 1:0] atom_cpl_exc,
    input logic [63:0] atom_cpl_data,
    input logic        sq_cpl_atom_ready,
    input logic        coh_resv_ok,
    input logic [ 7:0] sb_ssn_oldest,
    input logic        sb_ssn_any,
    input logic        sb_line_busy,
    input logic        sq_line_busy,
    input logic        atom_mp_valid,
    input logic [43:0] atom_mp_addr,
    input logic [ 1:0] atom_mp_size,
    input logic [ 2:0] atom_mp_type,
    input logic [ 3:0] atom_mp_amo_op,
    input logic [63:0] atom_mp_data,
    input logic [ 7:0] atom_mp_ssn,
    input logic        dp_mp_ready,
    input logic        dp_amo_old_valid,
    input logic        atom_amo_new_valid,
    input logic [63:0] atom_amo_new_data,
    input logic        atom_amo_new_write,
    input logic        atom_resv_valid,
    input logic        atom_resv_hold,
    input logic [37:0] atom_resv_line,
    input logic        lq_dev_valid,
    input logic [ 7:0] lq_dev_ptr,
    input logic        atom_dev_ready,
    input logic        atom_dev_done_valid,
    input logic        atom_ld_data_valid,
    input logic [ 7:0] atom_ld_data_rob,
    input logic [ 4:0] atom_ld_data_idx,
    input logic [63:0] atom_ld_data,
    input logic        dp_atom_ld_ready,
    input logic        atom_dev_st_open,
    input logic        atom_err_dev_valid,
    input logic [ 3:0] m_axi_awid,
    input logic [43:0] m_axi_awaddr,
    input logic [ 7:0] m_axi_awlen,
    input logic [ 2:0] m_axi_awsize,
    input logic        m_axi_awvalid,
    input logic        m_axi_awready,
    input logic [63:0] m_axi_wdata,
    input logic [ 7:0] m_axi_wstrb,
    input logic        m_axi_wlast,
    input logic        m_axi_wvalid,
    input logic        m_axi_wready,
    input logic        m_axi_bvalid,
    input logic        m_axi_bready,
    input logic [ 3:0] m_axi_arid,
    input logic [43:0] m_axi_araddr,
    input logic [ 7:0] m_axi_arlen,
    input logic [ 2:0] m_axi_arsize,
    input logic        m_axi_arvalid,
    input logic        m_axi_arready,
    input logic        m_axi_rvalid,
    input logic        m_axi_rready,
    input logic [ 2:0] seq_state,
    input logic        seq_rl,
    input logic        seq_lr_set,
    input logic [37:0] seq_line,
    input logic        seq_done_valid,
    input logic        dev_st_done_valid,
    input logic [ 2:0] devq_count,
    input logic        devq_push,
    input logic        devq_pop,
    input logic [ 2:0] dev_engine
);

  localparam int DEVQ_DEPTH = 4;
  localparam int HOLD_MAX = 64;
  localparam logic [2:0] S_IDLE = 3'd0;
  localparam logic [2:0] S_ORDER = 3'd1;
  localparam logic [2:0] S_PIPE = 3'd3;
  localparam logic [2:0] E_IDLE = 3'd0;
  localparam logic [2:0] E_WRITE = 3'd1;
  localparam logic [2:0] E_READ = 3'd2;
  localparam logic [1:0] MODE_RVWMO = 2'd0;

  function automatic logic ssn_before(logic [7:0] a, logic [7:0] b);
    logic [7:0] distance = a - b;
    return distance[7];
  endfunction

  wire strict = (regs_mode_active != MODE_RVWMO) || regs_mode_pending;
  wire own_oldest = !sb_ssn_any || (sb_ssn_oldest == atom_mp_ssn);
  wire st_take = sq_atom_valid && sq_atom_device && atom_sq_ready;
  wire op_take = sq_atom_valid && !sq_atom_device && atom_sq_ready;

  // --------------------------------------------------------------------------
  // Known values
  // --------------------------------------------------------------------------

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        atom_done_valid,
        atom_cpl_valid,
        atom_mp_valid,
        atom_amo_new_valid,
        atom_resv_valid,
        atom_resv_hold,
        atom_dev_done_valid,
        atom_ld_data_valid,
        atom_err_dev_valid,
        m_axi_awvalid,
        m_axi_wvalid,
        m_axi_bready,
        m_axi_arvalid,
        m_axi_rready
      }
  ))
  else $error("grf_atom: control output unknown");

  a_ready_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      (sq_atom_valid || lq_dev_valid) |-> !$isunknown(
      {atom_sq_ready, atom_dev_ready}
  ))
  else $error("grf_atom: ready unknown");

  // --------------------------------------------------------------------------
  // SQ hand-off and completion
  // --------------------------------------------------------------------------

  a_take_idle :
  assert property (@(posedge clk) disable iff (!rst_n) op_take |-> seq_state == S_IDLE)
  else $error("grf_atom: atomic taken while another is in flight");

  a_done_single :
  assert property (@(posedge clk) disable iff (!rst_n) !(seq_done_valid && dev_st_done_valid))
  else $error("grf_atom: two ops finished in one cycle");

  a_store_oldest :
  assert property (@(posedge clk) disable iff (!rst_n)
      st_take |-> !sb_ssn_any || sb_ssn_oldest == sq_atom_ssn)
  else $error("grf_atom: device store taken before older stores completed");

  a_cpl_hold :
  assert property (@(posedge clk) disable iff (!rst_n) atom_cpl_valid && !sq_cpl_atom_ready |=>
      atom_cpl_valid && $stable(
      {atom_cpl_rob, atom_cpl_exc, atom_cpl_data}
  ))
  else $error("grf_atom: completion dropped or changed before it was taken");

  // --------------------------------------------------------------------------
  // Maintenance pipe
  // --------------------------------------------------------------------------

  a_mp_hold :
  assert property (@(posedge clk) disable iff (!rst_n) atom_mp_valid && !dp_mp_ready |=>
      atom_mp_valid && $stable(
      {atom_mp_addr, atom_mp_size, atom_mp_type, atom_mp_ssn}
  ))
  else $error("grf_atom: maintenance pipe request dropped or changed");

  // Every op that completes an SSN enters while the answer reservation holds
  a_mp_resv :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(atom_mp_valid) |-> $past(coh_resv_ok))
  else $error("grf_atom: atomic offered to the pipe without the answer reservation");

  a_device_store_resv :
  assert property (@(posedge clk) disable iff (!rst_n) st_take |-> coh_resv_ok)
  else $error("grf_atom: device store taken without the answer reservation");

  a_mp_line_free :
  assert property (@(posedge clk) disable iff (!rst_n) atom_mp_valid |-> !sb_line_busy && !sq_line_busy)
  else $error("grf_atom: atomic sent while an older store to its line is pending");

  // The fence is decided by the mode in force in the op's last ordering
  // cycle. A MODE write that arrives after that does not recall an op already
  // offered to the pipe, because the request must then be held.
  logic order_fenced;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      order_fenced <= 1'b0;
    end else if (seq_state == S_ORDER) begin
      order_fenced <= strict || seq_rl;
    end
  end

  a_mp_older_done :
  assert property (@(posedge clk) disable iff (!rst_n) atom_mp_valid && order_fenced |-> own_oldest)
  else $error("grf_atom: fenced atomic sent while an older store is incomplete");

  c_mp_fence_late :
  cover property (@(posedge clk) disable iff (!rst_n) atom_mp_valid && !order_fenced && strict && !own_oldest);

  a_old_in_pipe :
  assert property (@(posedge clk) disable iff (!rst_n) dp_amo_old_valid |-> seq_state == S_PIPE)
  else $error("grf_atom: old value with no atomic in the pipe");

  a_new_follows_old :
  assert property (@(posedge clk) disable iff (!rst_n) dp_amo_old_valid |=> atom_amo_new_valid)
  else $error("grf_atom: new value not one cycle after the old value");

  a_new_only_after_old :
  assert property (@(posedge clk) disable iff (!rst_n) atom_amo_new_valid |-> $past(
      dp_amo_old_valid
  ))
  else $error("grf_atom: new value without an old value");

  // The new value is formed in its own cycle from the registered old value
  // and the operation registers, so the operation must not change under it.
  a_new_same_op :
  assert property (@(posedge clk) disable iff (!rst_n) atom_amo_new_valid |-> $stable(
      {atom_mp_type, atom_mp_amo_op, atom_mp_size, atom_mp_data, atom_mp_ssn}
  ))
  else $error("grf_atom: operation changed under the new value");

  a_new_data_known :
  assert property (@(posedge clk) disable iff (!rst_n) atom_amo_new_write |-> !$isunknown(
      atom_amo_new_data
  ))
  else $error("grf_atom: new value unknown on a write");

  a_write_with_valid :
  assert property (@(posedge clk) disable iff (!rst_n) atom_amo_new_write |-> atom_amo_new_valid)
  else $error("grf_atom: write without a new value");

  // --------------------------------------------------------------------------
  // Reservation
  // --------------------------------------------------------------------------

  // Cycles since the reservation was last taken afresh
  int hold_run;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_run <= 0;
    end else if (seq_lr_set && !(atom_resv_valid && atom_resv_line == seq_line)) begin
      hold_run <= 0;
    end else if (hold_run <= HOLD_MAX) begin
      hold_run <= hold_run + 1;
    end
  end

  a_hold_valid :
  assert property (@(posedge clk) disable iff (!rst_n) atom_resv_hold |-> atom_resv_valid)
  else $error("grf_atom: snoop hold without a reservation");

  a_hold_bound :
  assert property (@(posedge clk) disable iff (!rst_n) atom_resv_hold |-> hold_run <= HOLD_MAX)
  else $error("grf_atom: snoop hold longer than %0d cycles", HOLD_MAX);

  a_hold_from_lr :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      atom_resv_hold
  ) |-> $past(
      seq_lr_set
  ) && hold_run == 0)
  else $error("grf_atom: snoop hold started without an LR");

  // --------------------------------------------------------------------------
  // Device queue and loads
  // --------------------------------------------------------------------------

  a_devq_bound :
  assert property (@(posedge clk) disable iff (!rst_n) devq_count <= DEVQ_DEPTH)
  else $error("grf_atom: device queue count %0d", devq_count);

  a_devq_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) devq_push |-> devq_count < DEVQ_DEPTH || devq_pop)
  else $error("grf_atom: device queue overflow");

  a_devq_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) devq_pop |-> devq_count != 0)
  else $error("grf_atom: device queue underflow");

  a_load_single_push :
  assert property (@(posedge clk) disable iff (!rst_n) !(st_take && lq_dev_valid && atom_dev_ready))
  else $error("grf_atom: device store and load taken in one cycle");

  a_load_older_done :
  assert property (@(posedge clk) disable iff (!rst_n)
      lq_dev_valid && atom_dev_ready |-> !sb_ssn_any || ssn_before(
      lq_dev_ptr, sb_ssn_oldest
  ))
  else $error("grf_atom: device load taken before its older stores completed");

  a_ld_data_hold :
  assert property (@(posedge clk) disable iff (!rst_n) atom_ld_data_valid && !dp_atom_ld_ready |=>
      atom_ld_data_valid && $stable(
      {atom_ld_data_rob, atom_ld_data_idx, atom_ld_data}
  ))
  else $error("grf_atom: device load data dropped or changed");

  a_dev_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) atom_dev_done_valid |=> !atom_dev_done_valid)
  else $error("grf_atom: device load finished twice");

  // --------------------------------------------------------------------------
  // AXI master
  // --------------------------------------------------------------------------

  a_aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_awvalid && !m_axi_awready |=>
      m_axi_awvalid && $stable(
      {m_axi_awaddr, m_axi_awsize}
  ))
  else $error("grf_atom: AW dropped or changed before AWREADY");

  a_w_hold :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_wvalid && !m_axi_wready |=>
      m_axi_wvalid && $stable(
      {m_axi_wdata, m_axi_wstrb}
  ))
  else $error("grf_atom: W dropped or changed before WREADY");

  a_ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid && !m_axi_arready |=>
      m_axi_arvalid && $stable(
      {m_axi_araddr, m_axi_arsize}
  ))
  else $error("grf_atom: AR dropped or changed before ARREADY");

  // Device stores taken and not yet answered on B. The open flag must cover
  // each of them, and may stay up afterwards only while the answer
  // reservation is short, because its fall can complete a fence.
  logic [3:0] st_unanswered;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      st_unanswered <= '0;
    end else begin
      st_unanswered <= st_unanswered + 4'(st_take) - 4'(m_axi_bvalid && m_axi_bready);
    end
  end

  a_st_open_covers :
  assert property (@(posedge clk) disable iff (!rst_n) st_unanswered != '0 |-> atom_dev_st_open)
  else $error("grf_atom: device store awaits its response with the open flag low");

  a_st_open_falls_resv :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(
      atom_dev_st_open
  ) |-> $past(
      coh_resv_ok
  ))
  else $error("grf_atom: device open flag fell without the answer reservation");

  a_st_open_falls :
  assert property (@(posedge clk) disable iff (!rst_n) coh_resv_ok |=>
      st_unanswered != '0 || !atom_dev_st_open)
  else $error("grf_atom: device open flag high with every device store answered");

  c_st_open_held :
  cover property (@(posedge clk) disable iff (!rst_n) atom_dev_st_open && st_unanswered == '0);

  a_single_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awlen == 8'd0 && m_axi_arlen == 8'd0 && m_axi_wlast && m_axi_awid == 4'd0 && m_axi_arid == 4'd0)
  else $error("grf_atom: AXI access is not a single beat with ID 0");

  a_one_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n)
      !((m_axi_awvalid || m_axi_wvalid || m_axi_bready) && (m_axi_arvalid || m_axi_rready)))
  else $error("grf_atom: read and write outstanding together");

  a_bready_in_write :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_bready |-> dev_engine == E_WRITE)
  else $error("grf_atom: BREADY outside a write");

  a_rready_in_read :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_rready |-> dev_engine == E_READ)
  else $error("grf_atom: RREADY outside a read");

  a_strobe_matches_size :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_wvalid |->
      m_axi_wstrb == 8'((16'(1) << (1 << m_axi_awsize)) - 1) << m_axi_awaddr[2:0])
  else
    $error(
        "grf_atom: WSTRB %b does not match size %0d at %h", m_axi_wstrb, m_axi_awsize, m_axi_awaddr
    );

  a_idle_no_access :
  assert property (@(posedge clk) disable iff (!rst_n)
      dev_engine == E_IDLE |-> !(m_axi_awvalid || m_axi_wvalid || m_axi_arvalid || m_axi_bready || m_axi_rready))
  else $error("grf_atom: AXI active with the engine idle");

endmodule

bind grf_atom grf_atom_sva u_grf_atom_sva (
    .clk                (clk),
    .rst_n              (rst_n),
    .regs_mode_active   (regs_mode_active),
    .regs_mode_pending  (regs_mode_pending),
    .sq_atom_valid      (sq_atom_valid),
    .sq_atom_device     (sq_atom_device),
    .sq_atom_ssn        (sq_atom_ssn),
    .atom_sq_ready      (atom_sq_ready),
    .atom_done_valid    (atom_done_valid),
    .atom_cpl_valid     (atom_cpl_valid),
    .atom_cpl_rob       (atom_cpl_rob),
    .atom_cpl_exc       (atom_cpl_exc),
    .atom_cpl_data      (atom_cpl_data),
    .sq_cpl_atom_ready  (sq_cpl_atom_ready),
    .coh_resv_ok        (coh_resv_ok),
    .sb_ssn_oldest      (sb_ssn_oldest),
    .sb_ssn_any         (sb_ssn_any),
    .sb_line_busy       (sb_line_busy),
    .sq_line_busy       (sq_line_busy),
    .atom_mp_valid      (atom_mp_valid),
    .atom_mp_addr       (atom_mp_addr),
    .atom_mp_size       (atom_mp_size),
    .atom_mp_type       (atom_mp_type),
    .atom_mp_amo_op     (atom_mp_amo_op),
    .atom_mp_data       (atom_mp_data),
    .atom_mp_ssn        (atom_mp_ssn),
    .dp_mp_ready        (dp_mp_ready),
    .dp_amo_old_valid   (dp_amo_old_valid),
    .atom_amo_new_valid (atom_amo_new_valid),
    .atom_amo_new_data  (atom_amo_new_data),
    .atom_amo_new_write (atom_amo_new_write),
    .atom_resv_valid    (atom_resv_valid),
    .atom_resv_hold     (atom_resv_hold),
    .atom_resv_line     (atom_resv_line),
    .lq_dev_valid       (lq_dev_valid),
    .lq_dev_ptr         (lq_dev_ptr),
    .atom_dev_ready     (atom_dev_ready),
    .atom_dev_done_valid(atom_dev_done_valid),
    .atom_ld_data_valid (atom_ld_data_valid),
    .atom_ld_data_rob   (atom_ld_data_rob),
    .atom_ld_data_idx   (atom_ld_data_idx),
    .atom_ld_data       (atom_ld_data),
    .dp_atom_ld_ready   (dp_atom_ld_ready),
    .atom_dev_st_open   (atom_dev_st_open),
    .atom_err_dev_valid (atom_err_dev_valid),
    .m_axi_awid         (m_axi_awid),
    .m_axi_awaddr       (m_axi_awaddr),
    .m_axi_awlen        (m_axi_awlen),
    .m_axi_awsize       (m_axi_awsize),
    .m_axi_awvalid      (m_axi_awvalid),
    .m_axi_awready      (m_axi_awready),
    .m_axi_wdata        (m_axi_wdata),
    .m_axi_wstrb        (m_axi_wstrb),
    .m_axi_wlast        (m_axi_wlast),
    .m_axi_wvalid       (m_axi_wvalid),
    .m_axi_wready       (m_axi_wready),
    .m_axi_bvalid       (m_axi_bvalid),
    .m_axi_bready       (m_axi_bready),
    .m_axi_arid         (m_axi_arid),
    .m_axi_araddr       (m_axi_araddr),
    .m_axi_arlen        (m_axi_arlen),
    .m_axi_arsize       (m_axi_arsize),
    .m_axi_arvalid      (m_axi_arvalid),
    .m_axi_arready      (m_axi_arready),
    .m_axi_rvalid       (m_axi_rvalid),
    .m_axi_rready       (m_axi_rready),
    .seq_state          (u_seq.state_q),
    .seq_rl             (u_seq.rl_q),
    .seq_lr_set         (u_seq.lr_set),
    .seq_line           (atom_line_q),
    .seq_done_valid     (seq_done_valid),
    .dev_st_done_valid  (dev_st_done_valid),
    .devq_count         (u_dev.count_q),
    .devq_push          (u_dev.push),
    .devq_pop           (u_dev.pop),
    .dev_engine         (u_dev.engine_q)
);
