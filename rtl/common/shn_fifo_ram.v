// ============================================================================
// shn_fifo_ram.v : FIFO held in a two-port RAM
// ============================================================================

module shn_fifo_ram #(
    parameter DEPTH = 8,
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
  // Head stages
  // ---------------------------------------------------------------------------
  // The head is the RAM read data (stage A) or, once A has to make room for
  // the next read, the head register (stage B). The read is started from
  // registers only, whenever A is sure to be vacated, so pop never reaches
  // the RAM pins. For the same reason push and pop are not gated here: a push
  // into a full FIFO needs a pop in the same cycle, and a pop needs a head.
  //
  // Every push writes the RAM. A push into an empty FIFO, or one that meets
  // the pop of the last entry in B, is also loaded straight into B and its
  // row is skipped, so it reaches the head without a RAM read. A push that
  // meets the pop of the last entry from A goes through the RAM, so empty is
  // asserted for one cycle while count is one.

  reg [PTR_W-1:0] wr_ptr_q;
  reg [PTR_W-1:0] rd_ptr_q;
  reg [CNT_W-1:0] count_q;
  reg [CNT_W-1:0] unread_q;
  reg a_valid_q;
  reg b_valid_q;
  reg [WIDTH-1:0] b_data_q;
  wire [WIDTH-1:0] a_data;

  wire read = (unread_q != {CNT_W{1'b0}}) && !(a_valid_q && b_valid_q);
  wire a_vacate = a_valid_q && (!b_valid_q || pop);
  wire b_from_a = a_valid_q && (b_valid_q ? pop : !pop);
  wire bypass = push && (unread_q == {CNT_W{1'b0}}) && !a_valid_q && (!b_valid_q || pop);

  // ---------------------------------------------------------------------------
  // Store
  // ---------------------------------------------------------------------------

  shn_ram_1r1w #(
      .DEPTH  (DEPTH),
      .WIDTH  (WIDTH),
      .WMASK_W(1)
  ) u_ram (
      .clk  (clk),
      .re   (read),
      .raddr(rd_ptr_q),
      .rdata(a_data),
      .we   (push),
      .waddr(wr_ptr_q),
      .wdata(push_data),
      .wmask(1'b1)
  );

  // ---------------------------------------------------------------------------
  // Pointers, counts and stage flags
  // ---------------------------------------------------------------------------

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q  <= {PTR_W{1'b0}};
      rd_ptr_q  <= {PTR_W{1'b0}};
      count_q   <= {CNT_W{1'b0}};
      unread_q  <= {CNT_W{1'b0}};
      a_valid_q <= 1'b0;
      b_valid_q <= 1'b0;
    end else begin
      if (push) begin
        wr_ptr_q <= (wr_ptr_q == PTR_LAST) ? {PTR_W{1'b0}} : wr_ptr_q + 1'b1;
      end
      if (read || bypass) begin
        rd_ptr_q <= (rd_ptr_q == PTR_LAST) ? {PTR_W{1'b0}} : rd_ptr_q + 1'b1;
      end
      count_q <= count_q + {{(CNT_W - 1) {1'b0}}, push} - {{(CNT_W - 1) {1'b0}}, pop};
      unread_q <= unread_q + {{(CNT_W - 1) {1'b0}}, push && !bypass} - {{(CNT_W - 1) {1'b0}}, read};
      a_valid_q <= read || (a_valid_q && !a_vacate);
      b_valid_q <= b_from_a || bypass || (b_valid_q && !pop);
    end
  end

  always @(posedge clk) begin
    if (b_from_a) begin
      b_data_q <= a_data;
    end else if (bypass) begin
      b_data_q <= push_data;
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------

  assign pop_data = b_valid_q ? b_data_q : a_data;
  assign empty    = !(a_valid_q || b_valid_q);
  assign full     = (count_q == CNT_FULL);
  assign count    = count_q;

endmodule
