// ============================================================================
// cvh_mem_report.vh
// Error reports of the memory read and write units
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

// Protocol error of the memory port, with no line address
function automatic [`CVH_ERR_REP_W-1:1] cvh_mem_proto_report;
  input [`CVH_ERR_UNIT_W-1:0] unit_code;
  input [3:0] proto_code;
  input htid_valid;
  input [`CVH_HTID_W-1:0] htid;
  begin
    cvh_mem_proto_report = {
      {`CVH_LA_W{1'b0}},
      1'b0,
      4'd0,
      htid_valid,
      htid,
      4'd0,
      proto_code,
      unit_code,
      4'd1,
      `CVH_ERR_CLASS_PROTO
    };
  end
endfunction
