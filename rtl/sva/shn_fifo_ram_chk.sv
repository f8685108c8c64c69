// ============================================================================
// shn_fifo_ram_chk.sv : RAM FIFO use, count and stage checks
// ============================================================================

module shn_fifo_ram_chk #(
    parameter DEPTH = 8,
    parameter WIDTH = 8,
    parameter CNT_W = $clog2(DEPTH + 1)
) (
    input wire             clk,
    input wire             rst_n,
    input wire             push,
    input wire             pop,
    input wire             full,
    input wire             empty,
    input wire [CNT_W-1:0] count,
    input wire [CNT_W-1:0] unread_q,
    input wire             a_valid_q,
    input wire             b_valid_q,
    input wire             read,
    input wire             bypass
);

  // ---------------------------------------------------------------------------
  // Parameters
  // ---------------------------------------------------------------------------

  initial begin
    if (DEPTH < 1 || WIDTH < 1 || CNT_W < $clog2(DEPTH + 1)) begin
      $error("shn_fifo_ram: illegal DEPTH %0d, WIDTH %0d or CNT_W %0d", DEPTH, WIDTH, CNT_W);
    end
  end

  // ---------------------------------------------------------------------------
  // Use
  // ---------------------------------------------------------------------------

  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) !(push && full && !pop))
  else $error("shn_fifo_ram: push into a full FIFO");

  a_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) !(pop && empty))
  else $error("shn_fifo_ram: pop without a head");

  // ---------------------------------------------------------------------------
  // Count and flags
  // ---------------------------------------------------------------------------

  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(count) <= DEPTH)
  else $error("shn_fifo_ram: count %0d above depth", count);

  a_full_flag :
  assert property (@(posedge clk) disable iff (!rst_n) full == (32'(count) == DEPTH))
  else $error("shn_fifo_ram: full flag disagrees with count");

  a_empty_flag :
  assert property (@(posedge clk) disable iff (!rst_n) count == 0 |-> empty)
  else $error("shn_fifo_ram: head shown with no entry");

  a_refill :
  assert property (@(posedge clk) disable iff (!rst_n) (empty && count != 0) |=> !empty)
  else $error("shn_fifo_ram: head not refilled from the RAM");

  // ---------------------------------------------------------------------------
  // Head stages
  // ---------------------------------------------------------------------------

  a_stages :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(count) == int'(unread_q) + int'(a_valid_q) + int'(b_valid_q))
  else $error("shn_fifo_ram: stages do not add up to the count");

  a_read_room :
  assert property (@(posedge clk) disable iff (!rst_n) read |-> !(a_valid_q && b_valid_q))
  else $error("shn_fifo_ram: read with both head stages full");

  a_bypass_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      bypass |-> (unread_q == {CNT_W{1'b0}} && !a_valid_q))
  else $error("shn_fifo_ram: bypass past an older entry");

endmodule

bind shn_fifo_ram shn_fifo_ram_chk #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH),
    .CNT_W(CNT_W)
) u_fifo_ram_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .push     (push),
    .pop      (pop),
    .full     (full),
    .empty    (empty),
    .count    (count),
    .unread_q (unread_q),
    .a_valid_q(a_valid_q),
    .b_valid_q(b_valid_q),
    .read     (read),
    .bypass   (bypass)
);
