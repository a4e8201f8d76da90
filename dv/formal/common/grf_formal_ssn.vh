// ============================================================================
// grf_formal_ssn.vh : store sequence number order for the proofs
// ============================================================================

// True when earlier comes strictly before later within the SSN window
function automatic ssn_before;
  input [GRF_SSN_W-1:0] earlier;
  input [GRF_SSN_W-1:0] later;
  reg [GRF_SSN_W-1:0] distance;
  begin
    distance   = later - earlier;
    ssn_before = (distance != {GRF_SSN_W{1'b0}}) && !distance[GRF_SSN_W-1];
  end
endfunction

// True when earlier is later or comes before it within the SSN window
function automatic ssn_at_or_before;
  input [GRF_SSN_W-1:0] earlier;
  input [GRF_SSN_W-1:0] later;
  begin
    ssn_at_or_before = (earlier == later) || ssn_before(earlier, later);
  end
endfunction
