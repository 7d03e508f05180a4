// ============================================================================
// tb_gl_hooks.sv
// Testbench hooks of the netlist build
// ============================================================================

// The snoop-filter upset and recovery hooks bind to RTL units that the slice
// netlist does not have. Their imports are declared here as well, so that
// the testbench's DPI header exists when every slice is a netlist.
module tb_gl_imports;

  import "DPI-C" function int tb_upset_register(input string path);
  import "DPI-C" function int tb_upset_poll(
    input int id,
    output int row,
    output int first,
    output int count
  );
  import "DPI-C" function void tb_recover_released(input string path, input int cycles);
  import "DPI-C" function void tb_recover_dropped(input string path);

endmodule

bind cvh_top tb_gl_imports u_tb_gl_imports ();

// Counts the traffic through each netlist slice and prints it at the end
module tb_gl_traffic (
    input logic       clk,
    input logic       rst_n,
    input logic [2:0] slice_id,
    input logic       s_req_valid,
    input logic       s_req_ready,
    input logic       m_rsp_valid,
    input logic       m_rsp_ready,
    input logic       m_dat_valid,
    input logic       m_dat_ready
);

  longint requests;
  longint responses;
  longint beats;

  always @(posedge clk) begin
    if (!rst_n) begin
      requests  <= 0;
      responses <= 0;
      beats     <= 0;
    end else begin
      if (s_req_valid && s_req_ready) requests <= requests + 1;
      if (m_rsp_valid && m_rsp_ready) responses <= responses + 1;
      if (m_dat_valid && m_dat_ready) beats <= beats + 1;
    end
  end

  final begin
    $display("GL SLICE %0d netlist: %0d requests, %0d responses, %0d data beats", slice_id,
             requests, responses, beats);
  end

endmodule

bind cvh_slice_gl tb_gl_traffic u_tb_gl_traffic (
    .clk        (clk),
    .rst_n      (rst_n),
    .slice_id   (slice_id),
    .s_req_valid(s_req_valid),
    .s_req_ready(s_req_ready),
    .m_rsp_valid(m_rsp_valid),
    .m_rsp_ready(m_rsp_ready),
    .m_dat_valid(m_dat_valid),
    .m_dat_ready(m_dat_ready)
);
