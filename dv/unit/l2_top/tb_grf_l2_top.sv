// ============================================================================
// tb_grf_l2_top.sv : directed sanity run of grf_l2_top
// ============================================================================

`timescale 1ns / 1ps

module tb_grf_l2_top;

  `include "grf_params.vh"
  `include "grf_defs.vh"
  `include "grf_l2_params.vh"
  `include "grf_l2_defs.vh"

  localparam int TIMEOUT = 200;

  // --------------------------------------------------------------------------
  // DUT signals
  // --------------------------------------------------------------------------

  logic         clk;
  logic         rst_n;
  logic         apb_psel;
  logic         apb_penable;
  logic         apb_pwrite;
  logic [ 11:0] apb_paddr;
  logic [ 31:0] apb_pwdata;
  logic [ 31:0] apb_prdata;
  logic         apb_pready;
  logic         apb_pslverr;
  logic         l2_irq;
  logic         l2_req_valid;
  logic [  1:0] l2_req_opcode;
  logic [  3:0] l2_req_txn;
  logic [ 37:0] l2_req_addr;
  logic         home_req_credit;
  logic         l2_rsp_valid;
  logic         l2_rsp_opcode;
  logic [  2:0] l2_rsp_resp;
  logic [  5:0] l2_rsp_id;
  logic         home_rsp_credit;
  logic         l2_dat_valid;
  logic         l2_dat_kind;
  logic [  5:0] l2_dat_id;
  logic         l2_dat_beat;
  logic [255:0] l2_dat_data;
  logic         home_dat_credit;
  logic         home_snp_valid;
  logic         home_snp_opcode;
  logic [  5:0] home_snp_id;
  logic [ 37:0] home_snp_addr;
  logic         l2_snp_credit;
  logic         home_rspin_valid;
  logic         home_rspin_opcode;
  logic [  3:0] home_rspin_txn;
  logic         l2_rspin_credit;
  logic         home_dat_valid;
  logic [  3:0] home_dat_txn;
  logic         home_dat_beat;
  logic [  1:0] home_dat_grant;
  logic         home_dat_error;
  logic [255:0] home_dat_data;
  logic         l2_datin_credit;
  logic         lsu_req_valid;
  logic [  1:0] lsu_req_opcode;
  logic [  3:0] lsu_req_txn;
  logic [ 37:0] lsu_req_addr;
  logic         up_req_credit;
  logic         lsu_rsp_valid;
  logic         lsu_rsp_opcode;
  logic [  2:0] lsu_rsp_resp;
  logic [  5:0] lsu_rsp_id;
  logic         up_rsp_credit;
  logic         lsu_dat_valid;
  logic         lsu_dat_kind;
  logic [  5:0] lsu_dat_id;
  logic         lsu_dat_beat;
  logic [255:0] lsu_dat_data;
  logic         up_dat_credit;
  logic         up_snp_valid;
  logic         up_snp_opcode;
  logic [  5:0] up_snp_id;
  logic [ 37:0] up_snp_addr;
  logic         up_snp_mark;
  logic [  3:0] up_snp_entry;
  logic         lsu_snp_credit;
  logic         up_rspin_valid;
  logic         up_rspin_opcode;
  logic [  3:0] up_rspin_txn;
  logic         lsu_rspin_credit;
  logic         up_dat_valid;
  logic [  3:0] up_dat_txn;
  logic         up_dat_beat;
  logic [  1:0] up_dat_grant;
  logic         up_dat_error;
  logic [255:0] up_dat_data;
  logic         lsu_datin_credit;
  logic         lsu_ent_req_valid;
  logic [  3:0] lsu_ent_req_idx;
  logic [ 37:0] lsu_ent_req_line;
  logic         lsu_ent_req_store;
  logic         l2_ent_rsp_valid;
  logic [  3:0] l2_ent_rsp_idx;
  logic         l2_ent_rsp_grant;
  logic         lsu_ent_free_valid;
  logic [  3:0] lsu_ent_free_idx;
  logic         l2_resv_ok;

  grf_l2_top u_dut (.*);

  initial clk = 1'b0;
  always #1.25 clk = ~clk;

  int cycle;
  int errors;
  int checks;

  always @(posedge clk) cycle <= cycle + 1;

  task automatic fail(input string text);
    errors++;
    $error("cycle %0d: %s", cycle, text);
  endtask

  task automatic expect_int(input string what, input longint seen, input longint expected);
    checks++;
    if (seen != expected) fail($sformatf("%s: %0h, expected %0h", what, seen, expected));
  endtask

  function automatic logic [255:0] pattern(input logic [37:0] line, input int beat, input int salt);
    logic [255:0] data;
    for (int word = 0; word < 8; word++) begin
      data[word*32+:32] = line[31:0] ^ (salt << 16) ^ (beat << 8) ^ word;
    end
    return data;
  endfunction

  // --------------------------------------------------------------------------
  // Flits seen at the outputs
  // --------------------------------------------------------------------------

  typedef struct {
    int           cycle;
    logic [3:0]   code;
    logic [5:0]   id;
    logic [37:0]  addr;
    logic         beat;
    logic [1:0]   grant;
    logic         flag;
    logic [255:0] data;
  } flit_t;

  flit_t home_req_q[$];
  flit_t home_rsp_q[$];
  flit_t home_dat_q[$];
  flit_t up_snp_q[$];
  flit_t up_rspin_q[$];
  flit_t up_dat_q[$];
  flit_t ent_rsp_q[$];

  always @(posedge clk) begin
    if (rst_n) begin
      if (l2_req_valid) home_req_q.push_back('{cycle, 4'(l2_req_opcode), 6'(l2_req_txn), l2_req_addr, 0, 0, 0, 0});
      if (l2_rsp_valid) home_rsp_q.push_back('{cycle, {l2_rsp_opcode, l2_rsp_resp}, l2_rsp_id, 0, 0, 0, 0, 0});
      if (l2_dat_valid) home_dat_q.push_back('{cycle, 4'(l2_dat_kind), l2_dat_id, 0, l2_dat_beat, 0, 0, l2_dat_data});
      if (up_snp_valid) up_snp_q.push_back('{cycle, 4'(up_snp_opcode), up_snp_id, up_snp_addr, 0, 0, up_snp_mark, 0});
      if (up_rspin_valid) up_rspin_q.push_back('{cycle, 4'(up_rspin_opcode), 6'(up_rspin_txn), 0, 0, 0, 0, 0});
      if (l2_ent_rsp_valid) ent_rsp_q.push_back('{cycle, 0, 6'(l2_ent_rsp_idx), 0, 0, 0, l2_ent_rsp_grant, 0});
      if (up_dat_valid) begin
        up_dat_q.push_back('{cycle, 0, 6'(up_dat_txn), 0, up_dat_beat, up_dat_grant, up_dat_error, up_dat_data});
      end
    end
  end

  // Credits go back the cycle after each flit
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      home_req_credit  <= 1'b0;
      home_rsp_credit  <= 1'b0;
      home_dat_credit  <= 1'b0;
      lsu_snp_credit   <= 1'b0;
      lsu_rspin_credit <= 1'b0;
      lsu_datin_credit <= 1'b0;
    end else begin
      home_req_credit  <= l2_req_valid;
      home_rsp_credit  <= l2_rsp_valid;
      home_dat_credit  <= l2_dat_valid;
      lsu_snp_credit   <= up_snp_valid;
      lsu_rspin_credit <= up_rspin_valid;
      lsu_datin_credit <= up_dat_valid;
    end
  end

  task automatic wait_flit(input string what, ref flit_t queue[$], output flit_t flit);
    int waited = 0;
    while (queue.size() == 0 && waited < TIMEOUT) begin
      @(posedge clk);
      #0.1;
      waited++;
    end
    if (queue.size() == 0) begin
      fail({what, ": none seen"});
      $fatal(1, "FAIL: %0d errors", errors);
    end
    flit = queue.pop_front();
  endtask

  // --------------------------------------------------------------------------
  // Drivers
  // --------------------------------------------------------------------------

  task automatic idle_inputs();
    apb_psel           <= 1'b0;
    apb_penable        <= 1'b0;
    apb_pwrite         <= 1'b0;
    apb_paddr          <= '0;
    apb_pwdata         <= '0;
    home_snp_valid     <= 1'b0;
    home_snp_opcode    <= 1'b0;
    home_snp_id        <= '0;
    home_snp_addr      <= '0;
    home_rspin_valid   <= 1'b0;
    home_rspin_opcode  <= GRF_RSPIN_WBACK;
    home_rspin_txn     <= '0;
    home_dat_valid     <= 1'b0;
    home_dat_txn       <= '0;
    home_dat_beat      <= 1'b0;
    home_dat_grant     <= '0;
    home_dat_error     <= 1'b0;
    home_dat_data      <= '0;
    lsu_req_valid      <= 1'b0;
    lsu_req_opcode     <= '0;
    lsu_req_txn        <= '0;
    lsu_req_addr       <= '0;
    lsu_rsp_valid      <= 1'b0;
    lsu_rsp_opcode     <= 1'b0;
    lsu_rsp_resp       <= '0;
    lsu_rsp_id         <= '0;
    lsu_dat_valid      <= 1'b0;
    lsu_dat_kind       <= 1'b0;
    lsu_dat_id         <= '0;
    lsu_dat_beat       <= 1'b0;
    lsu_dat_data       <= '0;
    lsu_ent_req_valid  <= 1'b0;
    lsu_ent_req_idx    <= '0;
    lsu_ent_req_line   <= '0;
    lsu_ent_req_store  <= 1'b0;
    lsu_ent_free_valid <= 1'b0;
    lsu_ent_free_idx   <= '0;
  endtask

  task automatic lsu_request(input logic [1:0] opcode, input logic [3:0] txn, input logic [37:0] line);
    lsu_req_valid  <= 1'b1;
    lsu_req_opcode <= opcode;
    lsu_req_txn    <= txn;
    lsu_req_addr   <= line;
    @(posedge clk);
    lsu_req_valid <= 1'b0;
  endtask

  task automatic lsu_answer(input logic opcode, input logic [2:0] resp, input logic [5:0] id);
    lsu_rsp_valid  <= 1'b1;
    lsu_rsp_opcode <= opcode;
    lsu_rsp_resp   <= resp;
    lsu_rsp_id     <= id;
    @(posedge clk);
    lsu_rsp_valid <= 1'b0;
  endtask

  task automatic lsu_beats(input logic kind, input logic [5:0] id, input logic [37:0] line, input int salt);
    for (int beat = 0; beat < 2; beat++) begin
      lsu_dat_valid <= 1'b1;
      lsu_dat_kind  <= kind;
      lsu_dat_id    <= id;
      lsu_dat_beat  <= beat[0];
      lsu_dat_data  <= pattern(line, beat, salt);
      @(posedge clk);
    end
    lsu_dat_valid <= 1'b0;
  endtask

  task automatic home_fill(input logic [3:0] txn, input logic [1:0] grant, input logic [37:0] line,
                           input int salt);
    for (int beat = 0; beat < 2; beat++) begin
      home_dat_valid <= 1'b1;
      home_dat_txn   <= txn;
      home_dat_beat  <= beat[0];
      home_dat_grant <= grant;
      home_dat_error <= 1'b0;
      home_dat_data  <= pattern(line, beat, salt);
      @(posedge clk);
    end
    home_dat_valid <= 1'b0;
  endtask

  task automatic home_snoop(input logic opcode, input logic [5:0] id, input logic [37:0] line);
    home_snp_valid  <= 1'b1;
    home_snp_opcode <= opcode;
    home_snp_id     <= id;
    home_snp_addr   <= line;
    @(posedge clk);
    home_snp_valid <= 1'b0;
  endtask

  task automatic home_wback(input logic [3:0] txn);
    home_rspin_valid  <= 1'b1;
    home_rspin_opcode <= GRF_RSPIN_WBACK;
    home_rspin_txn    <= txn;
    @(posedge clk);
    home_rspin_valid <= 1'b0;
  endtask

  task automatic apb_read(input logic [11:0] addr, output logic [31:0] data);
    apb_psel    <= 1'b1;
    apb_penable <= 1'b0;
    apb_pwrite  <= 1'b0;
    apb_paddr   <= addr;
    @(posedge clk);
    apb_penable <= 1'b1;
    @(posedge clk);
    while (!apb_pready) @(posedge clk);
    data = apb_prdata;
    apb_psel    <= 1'b0;
    apb_penable <= 1'b0;
  endtask

  // --------------------------------------------------------------------------
  // Checks of one exchange
  // --------------------------------------------------------------------------

  task automatic expect_fill(input string what, input logic [3:0] txn, input logic [1:0] grant,
                             input logic [37:0] line, input int salt, output int first_cycle);
    flit_t flit;
    for (int beat = 0; beat < 2; beat++) begin
      wait_flit({what, " fill beat"}, up_dat_q, flit);
      if (beat == 0) first_cycle = flit.cycle;
      expect_int({what, " fill txn"}, flit.id, txn);
      expect_int({what, " fill beat"}, flit.beat, beat);
      expect_int({what, " fill grant"}, flit.grant, grant);
      expect_int({what, " fill error"}, flit.flag, 0);
      checks++;
      if (flit.data !== pattern(line, beat, salt)) fail($sformatf("%s fill beat %0d data", what, beat));
    end
  endtask

  task automatic expect_home_answer(input string what, input logic [5:0] id, input logic [2:0] resp,
                                    input logic [37:0] line, input int salt);
    flit_t flit;
    wait_flit({what, " answer"}, home_rsp_q, flit);
    expect_int({what, " answer opcode"}, flit.code[3], GRF_RSP_SNPRESP);
    expect_int({what, " answer resp"}, flit.code[2:0], resp);
    expect_int({what, " answer id"}, flit.id, id);
    if (resp == GRF_SNPRESP_I_D || resp == GRF_SNPRESP_S_D) begin
      for (int beat = 0; beat < 2; beat++) begin
        wait_flit({what, " data"}, home_dat_q, flit);
        expect_int({what, " data kind"}, flit.code[0], GRF_DAT_SNP);
        expect_int({what, " data id"}, flit.id, id);
        expect_int({what, " data beat"}, flit.beat, beat);
        checks++;
        if (flit.data !== pattern(line, beat, salt)) fail($sformatf("%s data beat %0d", what, beat));
      end
    end
  endtask

  // Read miss: the read goes to the home, the fill comes back to the LSU
  // and both CompAcks are sent
  task automatic read_miss(input string what, input logic [3:0] txn, input logic [37:0] line, input int salt);
    flit_t flit;
    int first;
    lsu_request(GRF_REQ_RD_SHARED, txn, line);
    wait_flit({what, " read to the home"}, home_req_q, flit);
    expect_int({what, " read opcode"}, flit.code, GRF_REQ_RD_SHARED);
    expect_int({what, " read txn"}, flit.id, txn);
    expect_int({what, " read line"}, flit.addr, line);
    home_fill(txn, GRF_GRANT_E, line, salt);
    expect_fill(what, txn, GRF_GRANT_E, line, salt, first);
    wait_flit({what, " CompAck"}, home_rsp_q, flit);
    expect_int({what, " CompAck opcode"}, flit.code[3], GRF_RSP_COMPACK);
    expect_int({what, " CompAck id"}, flit.id, txn);
    lsu_answer(GRF_RSP_COMPACK, GRF_SNPRESP_I, 6'(txn));
  endtask

  // Data of each line, as the salt of its pattern: the latest copy and the
  // home's memory
  int latest_salt[logic [37:0]];
  int home_salt[logic [37:0]];
  int recalls;

  function automatic logic [37:0] set_line(input logic [9:0] set, input int tag);
    return {28'(tag), set};
  endfunction

  // A read that misses in a full set. The home serves the read and the
  // WriteBack of the victim, and the LSU answers a recall, where one may
  // come, with new data. The WriteBack must carry the latest data of the
  // victim.
  task automatic read_evicting(input string what, input logic [3:0] txn, input logic [37:0] line,
                               input int salt, input bit recall_may, output logic [37:0] victim);
    flit_t flit;
    bit read_served;
    bit victim_gone;
    int first;
    int waited;
    logic [3:0] wb_txn;
    read_served = 0;
    victim_gone = 0;
    waited = 0;
    victim = '0;
    lsu_request(GRF_REQ_RD_SHARED, txn, line);
    while (!(read_served && victim_gone) && waited < TIMEOUT) begin
      if (home_req_q.size() != 0) begin
        flit = home_req_q.pop_front();
        if (flit.code == GRF_REQ_WRITEBACK) begin
          victim = flit.addr;
          wb_txn = flit.id[3:0];
          checks++;
          if (victim[9:0] != line[9:0] || victim == line || !latest_salt.exists(victim))
            fail($sformatf("%s: WriteBack of line %h, not of the set", what, victim));
          for (int beat = 0; beat < 2; beat++) begin
            wait_flit({what, " WriteBack data"}, home_dat_q, flit);
            expect_int({what, " WriteBack kind"}, flit.code[0], GRF_DAT_WB);
            expect_int({what, " WriteBack id"}, flit.id[3:0], wb_txn);
            expect_int({what, " WriteBack beat"}, flit.beat, beat);
            checks++;
            if (flit.data !== pattern(victim, beat, latest_salt[victim]))
              fail($sformatf("%s: WriteBack beat %0d of %h is not its latest data", what, beat, victim));
          end
          home_salt[victim] = latest_salt[victim];
          home_wback(wb_txn);
          victim_gone = 1;
        end else begin
          expect_int({what, " read opcode"}, flit.code, GRF_REQ_RD_SHARED);
          expect_int({what, " read txn"}, flit.id, txn);
          expect_int({what, " read line"}, flit.addr, line);
          home_fill(txn, GRF_GRANT_E, line, salt);
          read_served = 1;
        end
      end else if (up_snp_q.size() != 0) begin
        flit = up_snp_q.pop_front();
        checks++;
        if (!recall_may) fail($sformatf("%s: snoop of %h, and no recall was expected", what, flit.addr));
        expect_int({what, " recall kind"}, flit.id[5:4], GRF_L2_USNP_RECALL);
        expect_int({what, " recall opcode"}, flit.code, GRF_SNP_UNIQUE);
        recalls++;
        latest_salt[flit.addr] = salt + 50;
        lsu_answer(GRF_RSP_SNPRESP, GRF_SNPRESP_I_D, flit.id);
        lsu_beats(GRF_DAT_SNP, flit.id, flit.addr, salt + 50);
      end else begin
        @(posedge clk);
        #0.1;
        waited++;
      end
    end
    if (!(read_served && victim_gone)) fail({what, ": read or WriteBack not seen"});
    latest_salt[line] = salt;
    expect_fill(what, txn, GRF_GRANT_E, line, salt, first);
    wait_flit({what, " CompAck"}, home_rsp_q, flit);
    expect_int({what, " CompAck opcode"}, flit.code[3], GRF_RSP_COMPACK);
    expect_int({what, " CompAck id"}, flit.id, txn);
    lsu_answer(GRF_RSP_COMPACK, GRF_SNPRESP_I, 6'(txn));
  endtask

  // --------------------------------------------------------------------------
  // Run
  // --------------------------------------------------------------------------

  localparam logic [37:0] LINE_A = 38'h00_1234_5040;
  localparam logic [37:0] LINE_B = 38'h00_0abc_d180;
  localparam logic [37:0] LINE_C = 38'h00_0055_72c0;
  localparam logic [9:0] SET_A = 10'h155;
  localparam logic [9:0] SET_B = 10'h2aa;

  initial begin
    flit_t flit;
    int request_cycle;
    int first;
    int latency;
    logic [37:0] victim;
    logic [31:0] status;

    cycle = 0;
    errors = 0;
    checks = 0;
    rst_n = 1'b0;
    idle_inputs();
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);

    // Read miss of line A, granted E
    read_miss("miss A", 4'd0, LINE_A, 1);

    // Read hit of line A on another txn, E from the L2's copy in E
    // Flits are stamped with the cycle of the edge that samples them, and
    // the request driven now is sampled at the next edge
    repeat (4) @(posedge clk);
    request_cycle = cycle + 1;
    lsu_request(GRF_REQ_RD_SHARED, 4'd1, LINE_A);
    expect_fill("hit A", 4'd1, GRF_GRANT_E, LINE_A, 1, first);
    latency = first - request_cycle;
    $display("hit latency: first beat %0d cycles after the request (bound %0d)", latency, GRF_L2_HIT_LATENCY);
    checks++;
    if (latency > GRF_L2_HIT_LATENCY) fail($sformatf("hit latency %0d above %0d", latency, GRF_L2_HIT_LATENCY));
    checks++;
    if (home_req_q.size() != 0) fail("hit A sent a read to the home");
    lsu_answer(GRF_RSP_COMPACK, GRF_SNPRESP_I, 6'd1);

    // Write-back of line A with new data, answered with WbAck
    repeat (4) @(posedge clk);
    lsu_request(GRF_REQ_WRITEBACK, 4'b1000, LINE_A);
    lsu_beats(GRF_DAT_WB, 6'b001000, LINE_A, 2);
    wait_flit("write-back A WbAck", up_rspin_q, flit);
    expect_int("write-back A WbAck opcode", flit.code, GRF_RSPIN_WBACK);
    expect_int("write-back A WbAck txn", flit.id, 4'b1000);

    // SnpShared of line A, which the L1 no longer holds: the L2 answers
    // S_D with the written-back data and does not snoop the LSU
    repeat (4) @(posedge clk);
    home_snoop(GRF_SNP_SHARED, 6'd5, LINE_A);
    expect_home_answer("snoop A", 6'd5, GRF_SNPRESP_S_D, LINE_A, 2);
    checks++;
    if (up_snp_q.size() != 0) fail("snoop A went to the LSU");

    // Read miss of line B, then a SnpUnique that the LSU must answer
    repeat (4) @(posedge clk);
    read_miss("miss B", 4'd2, LINE_B, 3);
    repeat (4) @(posedge clk);
    home_snoop(GRF_SNP_UNIQUE, 6'd6, LINE_B);
    wait_flit("snoop B to the LSU", up_snp_q, flit);
    expect_int("snoop B opcode", flit.code, GRF_SNP_UNIQUE);
    expect_int("snoop B line", flit.addr, LINE_B);
    expect_int("snoop B mark", flit.flag, 0);
    expect_int("snoop B kind", flit.id[5:4], GRF_L2_USNP_HOME);
    repeat (3) @(posedge clk);
    lsu_answer(GRF_RSP_SNPRESP, GRF_SNPRESP_I_D, flit.id);
    lsu_beats(GRF_DAT_SNP, flit.id, LINE_B, 4);
    expect_home_answer("snoop B", 6'd6, GRF_SNPRESP_I_D, LINE_B, 4);

    // Store entry on line C, then a SnpUnique that parks in the entry. The
    // LSU's answer is forwarded to the home in the next cycle.
    repeat (4) @(posedge clk);
    read_miss("miss C", 4'd3, LINE_C, 5);
    repeat (4) @(posedge clk);
    request_cycle = cycle + 1;
    lsu_ent_req_valid <= 1'b1;
    lsu_ent_req_idx   <= 4'd2;
    lsu_ent_req_line  <= LINE_C;
    lsu_ent_req_store <= 1'b1;
    @(posedge clk);
    lsu_ent_req_valid <= 1'b0;
    wait_flit("entry C answer", ent_rsp_q, flit);
    expect_int("entry C answer cycle", flit.cycle - request_cycle, 4);
    expect_int("entry C answer idx", flit.id, 2);
    expect_int("entry C answer grant", flit.flag, 1);
    repeat (2) @(posedge clk);
    home_snoop(GRF_SNP_UNIQUE, 6'd7, LINE_C);
    wait_flit("snoop C to the LSU", up_snp_q, flit);
    expect_int("snoop C opcode", flit.code, GRF_SNP_UNIQUE);
    expect_int("snoop C line", flit.addr, LINE_C);
    expect_int("snoop C mark", flit.flag, 1);
    expect_int("snoop C kind", flit.id[5:4], GRF_L2_USNP_MARKED);
    expect_int("snoop C entry", flit.id[3:0], 2);
    repeat (5) @(posedge clk);
    checks++;
    if (home_rsp_q.size() != 0) fail("snoop C answered before its release");
    request_cycle = cycle + 1;
    lsu_answer(GRF_RSP_SNPRESP, GRF_SNPRESP_I, flit.id);
    lsu_ent_free_valid <= 1'b1;
    lsu_ent_free_idx   <= 4'd2;
    @(posedge clk);
    lsu_ent_free_valid <= 1'b0;
    wait_flit("snoop C answer", home_rsp_q, flit);
    expect_int("snoop C answer cycle", flit.cycle - request_cycle, 1);
    expect_int("snoop C answer opcode", flit.code[3], GRF_RSP_SNPRESP);
    expect_int("snoop C answer resp", flit.code[2:0], GRF_SNPRESP_I);
    expect_int("snoop C answer id", flit.id, 7);

    // Set A: eight lines written back by the LSU, so the victim of a ninth
    // has the L1 record I and leaves in the miss pass with the L2's data
    for (int way = 0; way < 8; way++) begin
      repeat (2) @(posedge clk);
      read_miss("fill A", 4'(way), set_line(SET_A, way + 1), 20 + way);
      latest_salt[set_line(SET_A, way + 1)] = 20 + way;
    end
    for (int way = 0; way < 8; way++) begin
      repeat (2) @(posedge clk);
      lsu_request(GRF_REQ_WRITEBACK, {1'b1, 3'(way)}, set_line(SET_A, way + 1));
      lsu_beats(GRF_DAT_WB, {3'b001, 3'(way)}, set_line(SET_A, way + 1), 30 + way);
      wait_flit("write-back A", up_rspin_q, flit);
      expect_int("write-back A WbAck txn", flit.id, {1'b1, 3'(way)});
      latest_salt[set_line(SET_A, way + 1)] = 30 + way;
    end
    repeat (4) @(posedge clk);
    read_evicting("evict A", 4'd0, set_line(SET_A, 9), 29, 0, victim);
    $display("evict A: victim %h left in the miss pass", victim);
    repeat (4) @(posedge clk);
    read_evicting("reread A", 4'd1, victim, home_salt[victim], 1, victim);

    // Set B: eight lines the LSU holds, so the victim of a ninth is recalled
    // and the LSU's answer data is written back
    for (int way = 0; way < 8; way++) begin
      repeat (2) @(posedge clk);
      read_miss("fill B", 4'(way), set_line(SET_B, way + 1), 60 + way);
      latest_salt[set_line(SET_B, way + 1)] = 60 + way;
    end
    repeat (4) @(posedge clk);
    recalls = 0;
    read_evicting("evict B", 4'd2, set_line(SET_B, 9), 69, 1, victim);
    expect_int("evict B recalls", recalls, 1);
    $display("evict B: victim %h recalled", victim);
    repeat (4) @(posedge clk);
    read_evicting("reread B", 4'd3, victim, home_salt[victim], 1, victim);

    // No error recorded
    repeat (4) @(posedge clk);
    apb_read(GRF_L2_REG_ERR_STAT, status);
    expect_int("ERR_STATUS", status, 0);

    // Nothing left over
    repeat (20) @(posedge clk);
    checks++;
    if (home_req_q.size() + home_rsp_q.size() + home_dat_q.size() + up_snp_q.size() + up_rspin_q.size() +
        up_dat_q.size() + ent_rsp_q.size() != 0)
      fail("flits left over at the end");

    $display("tb_grf_l2_top: %0d checks, %0d errors", checks, errors);
    if (errors != 0) $fatal(1, "FAIL");
    $display("PASS");
    $finish;
  end

endmodule
