// ============================================================================
// shn_fifo.v : synchronous flop FIFO
// ============================================================================

module shn_fifo #(
    parameter DEPTH = 4,
    parameter WIDTH = 8,
    parameter CNT_W = $clog2(DEPTH + 1)
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             push,
    input  wire [WIDTH-1:0] push_data,
    input  wire             pop,
    output wire [WIDTH-1:0] pop_data,
    output wire             full,
    output wire             empty,
    output wire [CNT_W-1:0] count
);

  localparam PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam integer LAST = DEPTH - 1;
  localparam [PTR_W-1:0] PTR_LAST = LAST[PTR_W-1:0];
  localparam integer FULL_COUNT = DEPTH;
  localparam [CNT_W-1:0] CNT_FULL = FULL_COUNT[CNT_W-1:0];

  // ---------------------------------------------------------------------------
  // Pointers and count
  // ---------------------------------------------------------------------------
  // A push into a full FIFO is taken only together with a pop, and a pop of
  // an empty FIFO is ignored.

  reg  [PTR_W-1:0] wr_ptr_q;
  reg  [PTR_W-1:0] rd_ptr_q;
  reg  [CNT_W-1:0] count_q;

  wire             do_pop = pop && (count_q != {CNT_W{1'b0}});
  wire             do_push = push && ((count_q != CNT_FULL) || do_pop);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q <= {PTR_W{1'b0}};
      rd_ptr_q <= {PTR_W{1'b0}};
      count_q  <= {CNT_W{1'b0}};
    end else begin
      if (do_push) begin
        wr_ptr_q <= (wr_ptr_q == PTR_LAST) ? {PTR_W{1'b0}} : wr_ptr_q + 1'b1;
      end
      if (do_pop) begin
        rd_ptr_q <= (rd_ptr_q == PTR_LAST) ? {PTR_W{1'b0}} : rd_ptr_q + 1'b1;
      end
      if (do_push && !do_pop) begin
        count_q <= count_q + 1'b1;
      end else if (do_pop && !do_push) begin
        count_q <= count_q - 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Storage
  // ---------------------------------------------------------------------------

  reg [WIDTH-1:0] entry_q[0:DEPTH-1];

  always @(posedge clk) begin
    if (do_push) begin
      entry_q[wr_ptr_q] <= push_data;
    end
  end

  assign pop_data = entry_q[rd_ptr_q];
  assign full     = (count_q == CNT_FULL);
  assign empty    = (count_q == {CNT_W{1'b0}});
  assign count    = count_q;

endmodule
