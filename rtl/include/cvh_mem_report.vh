// ============================================================================
// cvh_mem_report.vh
// Error report of a memory read or write
// ============================================================================

// Included inside module bodies, so there is no include guard. The syndrome
// field carries the attempts, 4'hF for sixteen, and the worst response.
function automatic [`CVH_ERR_REP_W-1:1] cvh_mem_report;
  input [`CVH_ERR_UNIT_W-1:0] unit_code;
  input [`CVH_ERR_CLASS_W-1:0] class_code;
  input [`CVH_HTID_W-1:0] htid;
  input [`CVH_MEM_RETRY_COUNT_W:0] attempts;
  input [1:0] resp;
  input [`CVH_LA_W-1:0] la;
  begin
    cvh_mem_report = {
      la,
      1'b0,
      4'd0,
      1'b1,
      htid,
      attempts[`CVH_MEM_RETRY_COUNT_W] ? 4'hF : attempts[3:0],
      2'b00,
      resp,
      unit_code,
      4'd1,
      class_code
    };
  end
endfunction
