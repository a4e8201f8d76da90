// ============================================================================
// grf_rrb_state.v : RRB entry registers and release
// ============================================================================

module grf_rrb_state (
    clk,
    clk_cam,
    rst_n,
    sb_ssn_oldest,
    sb_ssn_any,
    sq_flush_valid,
    sq_flush_ssn,
    sb_boundary_valid,
    req_a_line,
    req_a_way,
    req_a_ptr,
    req_b_line,
    req_b_way,
    req_b_ptr,
    alloc_a_vec,
    alloc_b_vec,
    fwd_a_vec,
    fwd_b_vec,
    store_vec,
    join_vec,
    dp_park_valid_m1,
    dp_park_idx_m1,
    dp_park_snp_id_m1,
    dp_park_unique_m1,
    coh_repl_park_mshr,
    repl_accept_vec,
    home_take_vec,
    repl_clear_vec,
    entry_valid,
    entry_rel,
    entry_open,
    entry_store,
    entry_home,
    entry_repl,
    entry_line,
    entry_way,
    entry_ptr,
    entry_age,
    entry_snp_id,
    entry_unique,
    entry_mshr
);

  `include "grf_params.vh"
  `include "grf_defs.vh"

  localparam integer ENTRIES = GRF_RRB_ENTRIES;
  localparam integer IDX_W = GRF_RRB_IDX_W;
  localparam integer LINE_W = GRF_LINE_ADDR_W;
  localparam integer WAY_W = GRF_WAY_W;
  localparam integer SSN_W = GRF_SSN_W;
  localparam integer AGE_W = 4;
  localparam integer WAIT_W = AGE_W + 1;
  localparam integer SNP_W = GRF_SNP_ID_W;
  localparam integer MSHR_W = GRF_MSHR_IDX_W;

  // The entry is released one cycle after its store was written and the SB
  // reported it, so the age starts at 2 in the release cycle. The count has
  // one more bit than the reported age, so that the order of releases holds
  // well past the answer bound.
  localparam [WAIT_W-1:0] AGE_AT_RELEASE = 2;
  localparam [WAIT_W-1:0] AGE_MAX = {WAIT_W{1'b1}};

  input clk;
  input clk_cam;
  input rst_n;
  input [SSN_W-1:0] sb_ssn_oldest;
  input sb_ssn_any;
  input sq_flush_valid;
  input [SSN_W-1:0] sq_flush_ssn;
  input sb_boundary_valid;
  input [LINE_W-1:0] req_a_line;
  input [WAY_W-1:0] req_a_way;
  input [SSN_W-1:0] req_a_ptr;
  input [LINE_W-1:0] req_b_line;
  input [WAY_W-1:0] req_b_way;
  input [SSN_W-1:0] req_b_ptr;
  input [ENTRIES-1:0] alloc_a_vec;
  input [ENTRIES-1:0] alloc_b_vec;
  input [ENTRIES-1:0] fwd_a_vec;
  input [ENTRIES-1:0] fwd_b_vec;
  input [ENTRIES-1:0] store_vec;
  input [ENTRIES-1:0] join_vec;
  input dp_park_valid_m1;
  input [IDX_W-1:0] dp_park_idx_m1;
  input [SNP_W-1:0] dp_park_snp_id_m1;
  input dp_park_unique_m1;
  input [MSHR_W-1:0] coh_repl_park_mshr;
  input [ENTRIES-1:0] repl_accept_vec;
  input [ENTRIES-1:0] home_take_vec;
  input [ENTRIES-1:0] repl_clear_vec;
  output [ENTRIES-1:0] entry_valid;
  output [ENTRIES-1:0] entry_rel;
  output [ENTRIES-1:0] entry_open;
  output [ENTRIES-1:0] entry_store;
  output [ENTRIES-1:0] entry_home;
  output [ENTRIES-1:0] entry_repl;
  output [ENTRIES*LINE_W-1:0] entry_line;
  output [ENTRIES*WAY_W-1:0] entry_way;
  output [ENTRIES*SSN_W-1:0] entry_ptr;
  output [ENTRIES*WAIT_W-1:0] entry_age;
  output [ENTRIES*SNP_W-1:0] entry_snp_id;
  output [ENTRIES-1:0] entry_unique;
  output [ENTRIES*MSHR_W-1:0] entry_mshr;

  function ssn_before;
    input [SSN_W-1:0] earlier;
    input [SSN_W-1:0] later;
    reg [SSN_W-1:0] distance;
    begin
      distance   = later - earlier;
      ssn_before = (distance != {SSN_W{1'b0}}) && !distance[SSN_W-1];
    end
  endfunction

  wire [ENTRIES-1:0] park_vec = {{(ENTRIES - 1) {1'b0}}, dp_park_valid_m1} << dp_park_idx_m1;

  // --------------------------------------------------------------------------
  // Entries
  // --------------------------------------------------------------------------

  genvar entry;
  generate
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin : g_entry
      reg valid_q;
      reg rel_q;
      reg open_q;
      reg home_q;
      reg repl_q;
      reg [LINE_W-1:0] line_q;
      reg [WAY_W-1:0] way_q;
      reg [SSN_W-1:0] ptr_q;
      reg store_q;
      reg [SNP_W-1:0] snp_id_q;
      reg unique_q;
      reg [MSHR_W-1:0] mshr_q;
      reg [WAIT_W-1:0] age_q;

      wire alloc_a = alloc_a_vec[entry];
      wire alloc_b = alloc_b_vec[entry];
      wire alloc = alloc_a || alloc_b;
      wire moved = fwd_a_vec[entry] || fwd_b_vec[entry];

      // Pointer satisfied: every SSN up to it is complete
      wire satisfied = !sb_ssn_any || ssn_before(ptr_q, sb_ssn_oldest);

      // A pointer moved by a merge is checked again next cycle
      wire releasing = valid_q && !rel_q && satisfied && !moved;

      wire home_done = !home_q || home_take_vec[entry];
      wire repl_done = !repl_q || repl_clear_vec[entry];
      wire free = valid_q && rel_q && home_done && repl_done;

      // Control
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          valid_q <= 1'b0;
          rel_q   <= 1'b0;
          open_q  <= 1'b0;
          home_q  <= 1'b0;
          repl_q  <= 1'b0;
          age_q   <= {WAIT_W{1'b0}};
        end else begin
          if (alloc) begin
            valid_q <= 1'b1;
          end else if (free) begin
            valid_q <= 1'b0;
          end

          if (alloc || free) begin
            rel_q <= 1'b0;
          end else if (releasing) begin
            rel_q <= 1'b1;
          end

          if (join_vec[entry]) begin
            open_q <= 1'b1;
          end else if (sb_boundary_valid || alloc || free) begin
            open_q <= 1'b0;
          end

          if (park_vec[entry]) begin
            home_q <= 1'b1;
          end else if (home_take_vec[entry]) begin
            home_q <= 1'b0;
          end

          if (repl_accept_vec[entry]) begin
            repl_q <= 1'b1;
          end else if (repl_clear_vec[entry]) begin
            repl_q <= 1'b0;
          end

          if (releasing) begin
            age_q <= AGE_AT_RELEASE;
          end else if (rel_q && age_q != AGE_MAX) begin
            age_q <= age_q + 1'b1;
          end
        end
      end

      // Payload on the gated clock
      always @(posedge clk_cam) begin
        if (alloc) begin
          line_q  <= alloc_a ? req_a_line : req_b_line;
          way_q   <= alloc_a ? req_a_way : req_b_way;
          store_q <= alloc_a;
        end else if (store_vec[entry]) begin
          store_q <= 1'b1;
        end

        if (alloc_a || fwd_a_vec[entry]) begin
          ptr_q <= req_a_ptr;
        end else if (alloc_b || fwd_b_vec[entry]) begin
          ptr_q <= req_b_ptr;
        end else if (sq_flush_valid && ssn_before(sq_flush_ssn, ptr_q)) begin
          ptr_q <= sq_flush_ssn;
        end

        if (park_vec[entry]) begin
          snp_id_q <= dp_park_snp_id_m1;
          unique_q <= dp_park_unique_m1;
        end

        if (repl_accept_vec[entry]) begin
          mshr_q <= coh_repl_park_mshr;
        end
      end

      assign entry_valid[entry]               = valid_q;
      assign entry_rel[entry]                 = rel_q;
      assign entry_open[entry]                = open_q;
      assign entry_home[entry]                = home_q;
      assign entry_repl[entry]                = repl_q;
      assign entry_store[entry]               = store_q;
      assign entry_line[entry*LINE_W+:LINE_W] = line_q;
      assign entry_way[entry*WAY_W+:WAY_W]    = way_q;
      assign entry_ptr[entry*SSN_W+:SSN_W]    = ptr_q;
      assign entry_age[entry*WAIT_W+:WAIT_W]  = age_q;
      assign entry_snp_id[entry*SNP_W+:SNP_W] = snp_id_q;
      assign entry_unique[entry]              = unique_q;
      assign entry_mshr[entry*MSHR_W+:MSHR_W] = mshr_q;
    end
  endgenerate

endmodule
