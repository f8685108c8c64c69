// ============================================================================
// shn_fifo_chk.sv : FIFO overflow, underflow and count checks
// ============================================================================

module shn_fifo_chk #(
    parameter DEPTH = 4,
    parameter WIDTH = 8,
    parameter CNT_W = $clog2(DEPTH + 1)
) (
    input wire             clk,
    input wire             rst_n,
    input wire             push,
    input wire             pop,
    input wire             full,
    input wire             empty,
    input wire [CNT_W-1:0] count
);

  // ---------------------------------------------------------------------------
  // Parameters
  // ---------------------------------------------------------------------------

  initial begin
    if (DEPTH < 1 || WIDTH < 1 || CNT_W < $clog2(DEPTH + 1)) begin
      $error("shn_fifo: illegal DEPTH %0d, WIDTH %0d or CNT_W %0d", DEPTH, WIDTH, CNT_W);
    end
  end

  // ---------------------------------------------------------------------------
  // Use
  // ---------------------------------------------------------------------------

  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) !(push && full && !pop))
  else $error("shn_fifo: push into a full FIFO");

  a_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) !(pop && empty))
  else $error("shn_fifo: pop of an empty FIFO");

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------

  // set from the second cycle out of reset, when $past is meaningful
  reg armed_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      armed_q <= 1'b0;
    end else begin
      armed_q <= 1'b1;
    end
  end

  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(count) <= DEPTH)
  else $error("shn_fifo: count %0d above depth", count);

  a_empty_flag :
  assert property (@(posedge clk) disable iff (!rst_n) empty == (count == 0))
  else $error("shn_fifo: empty flag disagrees with count");

  a_full_flag :
  assert property (@(posedge clk) disable iff (!rst_n) full == (32'(count) == DEPTH))
  else $error("shn_fifo: full flag disagrees with count");

  a_count_step :
  assert property (@(posedge clk) disable iff (!rst_n) armed_q |-> count == $past(
      count
  ) + ($past(
      push && (!full || pop)
  ) ? 1 : 0) - ($past(
      pop && !empty
  ) ? 1 : 0))
  else $error("shn_fifo: count moved without a push or pop");

endmodule
