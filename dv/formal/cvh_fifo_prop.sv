// ============================================================================
// cvh_fifo_prop.sv
// Formal properties of the synchronous FIFO
// ============================================================================
module cvh_fifo_prop #(
    parameter WIDTH = 4,
    parameter DEPTH = 4
) (
    input logic             clk,
    input logic             rst_n,
    input logic             push,
    input logic [WIDTH-1:0] push_data,
    input logic             pop,
    input logic [WIDTH-1:0] first_tag,
    input logic [WIDTH-1:0] second_tag
);

  localparam CNT_W = $clog2(DEPTH + 1);
  localparam PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  logic             full;
  logic             empty;
  logic [WIDTH-1:0] pop_data;
  logic [CNT_W-1:0] count;

  cvh_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (push),
      .push_data(push_data),
      .full     (full),
      .pop      (pop),
      .pop_data (pop_data),
      .empty    (empty),
      .count    (count)
  );

  logic push_accept;
  logic pop_accept;
  assign push_accept = push && !full;
  assign pop_accept  = pop && !empty;

  // ==========================================================================
  // Environment
  // ==========================================================================

  logic started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
  end

  // The two tags are fixed for the run and each is written at most once, the
  // first ahead of the second. Every other value is unconstrained.
  m_tags_stable :
  assume property (@(posedge clk) disable iff (!rst_n)
                   first_tag == $past(first_tag) && second_tag == $past(second_tag));

  m_tags_differ :
  assume property (@(posedge clk) first_tag != second_tag);

  logic             first_in;
  logic             second_in;
  logic             first_done;
  logic             second_done;
  logic             first_sent;
  logic             second_sent;
  logic [CNT_W-1:0] first_pos;
  logic [CNT_W-1:0] second_pos;

  assign first_sent  = first_in || first_done;
  assign second_sent = second_in || second_done;

  m_first_once :
  assume property (@(posedge clk) disable iff (!rst_n)
                   !(push && push_data == first_tag && first_sent));

  m_second_once :
  assume property (@(posedge clk) disable iff (!rst_n)
                   !(push && push_data == second_tag && (second_sent || !first_sent)));

  // ==========================================================================
  // Tagged entries
  // ==========================================================================

  // Each tag records how many entries are ahead of it

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      first_done  <= 1'b0;
      second_done <= 1'b0;
      first_in    <= 1'b0;
      second_in   <= 1'b0;
      first_pos   <= '0;
      second_pos  <= '0;
    end else begin
      if (push_accept && push_data == first_tag) begin
        first_in  <= 1'b1;
        first_pos <= count - CNT_W'(pop_accept);
      end else if (first_in && pop_accept) begin
        if (first_pos == '0) begin
          first_in   <= 1'b0;
          first_done <= 1'b1;
        end else begin
          first_pos <= first_pos - 1'b1;
        end
      end

      if (push_accept && push_data == second_tag) begin
        second_in  <= 1'b1;
        second_pos <= count - CNT_W'(pop_accept);
      end else if (second_in && pop_accept) begin
        if (second_pos == '0) begin
          second_in   <= 1'b0;
          second_done <= 1'b1;
        end else begin
          second_pos <= second_pos - 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  // Nothing lost
  a_first_counted :
  assert property (@(posedge clk) disable iff (!rst_n) !first_in || first_pos < count);

  a_second_counted :
  assert property (@(posedge clk) disable iff (!rst_n) !second_in || second_pos < count);

  a_first_at_head :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !(first_in && first_pos == '0) || pop_data == first_tag);

  a_second_at_head :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !(second_in && second_pos == '0) || pop_data == second_tag);

  // Nothing duplicated or invented
  a_first_once :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !(pop_accept && pop_data == first_tag) || (first_in && first_pos == '0));

  a_second_once :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !(pop_accept && pop_data == second_tag) || (second_in && second_pos == '0));

  // Order kept
  a_order :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !(pop_accept && pop_data == second_tag) || !first_in);

  // Flags
  a_flags :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (full == (count == CNT_W'(DEPTH))) && (empty == (count == '0))
                   && (count <= CNT_W'(DEPTH)));

  // No write accepted when full
  logic refused;
  always_ff @(posedge clk) refused <= rst_n && full && push && !pop;

  a_full_refuses :
  assert property (@(posedge clk) disable iff (!rst_n) !refused || full);

  // ==========================================================================
  // Reachability
  // ==========================================================================

  c_second_out :
  cover property (@(posedge clk) disable iff (!rst_n)
                  pop_accept && pop_data == second_tag && second_in && first_done);

  c_full_refused :
  cover property (@(posedge clk) disable iff (!rst_n) refused && first_in && second_in);

  // ==========================================================================
  // Induction invariants
  // ==========================================================================

  // An idle FIFO keeps any state, so k-induction needs the pointers, the
  // storage and the tag bookkeeping tied together explicitly.
  logic [PTR_W:0] first_slot;
  logic [PTR_W:0] second_slot;
  logic [PTR_W:0] wr_expect;
  assign first_slot  = (u_fifo.rd_ptr_reg + first_pos) % DEPTH;
  assign second_slot = (u_fifo.rd_ptr_reg + second_pos) % DEPTH;
  assign wr_expect   = (u_fifo.rd_ptr_reg + count) % DEPTH;

  // Pointers
  a_pointers :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (u_fifo.rd_ptr_reg < DEPTH) && (u_fifo.wr_ptr_reg < DEPTH)
                   && (wr_expect == u_fifo.wr_ptr_reg));

  // Tag bookkeeping
  a_tag_order :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !second_in || (first_in ? first_pos < second_pos : first_done));

  // Storage holds each tag at its slot and nowhere else in the live range
  logic [WIDTH-1:0] slots[0:DEPTH-1];
  for (genvar slot = 0; slot < DEPTH; slot++) begin : g_slot
    logic [PTR_W:0] offset;
    assign slots[slot] = u_fifo.store[slot];
    assign offset      = (slot + DEPTH - u_fifo.rd_ptr_reg) % DEPTH;

    a_first_unique :
    assert property (@(posedge clk) disable iff (!rst_n)
                     !(offset < count && slots[slot] == first_tag)
                     || (first_in && first_pos == offset));

    a_second_unique :
    assert property (@(posedge clk) disable iff (!rst_n)
                     !(offset < count && slots[slot] == second_tag)
                     || (second_in && second_pos == offset));
  end

  a_first_stored :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !first_in || slots[first_slot[PTR_W-1:0]] == first_tag);

  a_second_stored :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !second_in || slots[second_slot[PTR_W-1:0]] == second_tag);

endmodule
