// ============================================================================
// tb_cl_array_probe.sv : reads of the L2 data array
// ============================================================================

// Bound into every grf_l2_data: names the unit's instance path, so that the
// reads of the RAM wrappers below it are told from those of the tag macros
// and of the L1, and counts the array reads that the pipe asks for
// (l2p_t2_acc without l2p_t2_wr, L2 microarchitecture section 6.1).
module tb_cl_data_mark (
    input logic clk,
    input logic rst_n,
    input logic l2p_t2_acc,
    input logic l2p_t2_wr
);

  int unit;

  initial begin
    unit = tb_rrb_probe_pkg::unit_of($sformatf("%m"));
    tb_cl_probe_pkg::data_paths[unit].push_back(tb_cl_probe_pkg::parent_of($sformatf("%m")));
  end

  always @(posedge clk) begin
    if (rst_n && l2p_t2_acc && !l2p_t2_wr) tb_cl_probe_pkg::data_reads[unit]++;
  end

endmodule

// Bound into every grf_ram_sp: macro reads, by instance
module tb_cl_ram_probe #(
    parameter int LANES = 1
) (
    input logic             clk,
    input logic             ce,
    input logic [LANES-1:0] we
);

  int index;

  initial index = tb_cl_probe_pkg::register_ram(tb_cl_probe_pkg::parent_of($sformatf("%m")));

  always @(posedge clk) begin
    if (ce === 1'b1 && we == '0) tb_cl_probe_pkg::ram_reads[index]++;
  end

endmodule

bind grf_l2_data tb_cl_data_mark u_tb_cl_data_mark (
    .clk       (clk),
    .rst_n     (rst_n),
    .l2p_t2_acc(l2p_t2_acc),
    .l2p_t2_wr (l2p_t2_wr)
);

bind grf_ram_sp tb_cl_ram_probe #(
    .LANES(LANES)
) u_tb_cl_ram_probe (
    .clk(clk),
    .ce (ce),
    .we (we)
);
