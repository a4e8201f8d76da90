`verilator_config

// The behavioural clock gate holds its enable in a latch while clk is high.
// Synthesis replaces it with the library clock-gate cell.
lint_off -rule LATCH -file "*rtl/common/grf_clkgate.v" -match "*enable_latched*"

// The shared include files declare every size and encoding (GRF_*) as a
// localparam in each module that includes them, and each module uses only a
// few. Verilator reports these against the including file.
lint_off -rule UNUSEDPARAM -file "*" -match "Parameter is not used: 'GRF_*'"
