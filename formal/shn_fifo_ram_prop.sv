// ============================================================================
// shn_fifo_ram_prop.sv : RAM FIFO order, loss, count and flag proof
// ============================================================================

module shn_fifo_ram_prop #(
    parameter DEPTH = 4,
    parameter WIDTH = 4
) (
    input wire             clk,
    input wire             rst_n,
    input wire             push,
    input wire [WIDTH-1:0] push_data,
    input wire             pop,
    input wire             mark
);

  localparam CNT_W = $clog2(DEPTH + 1);

  wire [WIDTH-1:0] pop_data;
  wire             full;
  wire             empty;
  wire [CNT_W-1:0] count;

  shn_fifo_ram #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH),
      .CNT_W(CNT_W)
  ) u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (push),
      .push_data(push_data),
      .pop      (pop),
      .pop_data (pop_data),
      .full     (full),
      .empty    (empty),
      .count    (count)
  );

  // ---------------------------------------------------------------------------
  // Reset
  // ---------------------------------------------------------------------------

  reg started_q = 1'b0;

  always @(posedge clk) begin
    started_q <= 1'b1;
  end

  always @(*) begin
    if (!started_q) assume (!rst_n);
  end

  // ---------------------------------------------------------------------------
  // Use
  // ---------------------------------------------------------------------------
  // The FIFO does not gate its push and pop, so the user must not push into
  // a full FIFO without a pop, nor pop while empty.

  always @(*) begin
    assume (!rst_n || !pop || !empty);
    assume (!rst_n || !push || !full || pop);
  end

  // ---------------------------------------------------------------------------
  // Shadow count
  // ---------------------------------------------------------------------------

  reg [CNT_W-1:0] shadow_q;
  reg             late_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_q <= {CNT_W{1'b0}};
      late_q   <= 1'b0;
    end else begin
      shadow_q <= shadow_q + push - pop;
      late_q   <= empty && (count != 0);
    end
  end

  // ---------------------------------------------------------------------------
  // Tracked entry
  // ---------------------------------------------------------------------------
  // One pushed entry, chosen by mark, is followed with the number of entries
  // ahead of it. It must reach the head unchanged and leave with exactly the
  // pop that finds nothing ahead of it.

  reg             track_q;
  reg [CNT_W-1:0] ahead_q;
  reg [WIDTH-1:0] value_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      track_q <= 1'b0;
      ahead_q <= {CNT_W{1'b0}};
      value_q <= {WIDTH{1'b0}};
    end else if (!track_q) begin
      if (push && mark) begin
        track_q <= 1'b1;
        ahead_q <= count - pop;
        value_q <= push_data;
      end
    end else if (pop) begin
      if (ahead_q == {CNT_W{1'b0}}) begin
        track_q <= 1'b0;
      end else begin
        ahead_q <= ahead_q - 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------

  a_count_shadow :
  assert property (@(posedge clk) !rst_n || count == shadow_q);

  a_count_range :
  assert property (@(posedge clk) !rst_n || count <= DEPTH);

  a_full_flag :
  assert property (@(posedge clk) !rst_n || (full == (count == DEPTH)));

  a_empty_flag :
  assert property (@(posedge clk) !rst_n || count != 0 || empty);

  a_empty_late :
  assert property (@(posedge clk) !rst_n || !late_q || !empty);

  a_tracked_inside :
  assert property (@(posedge clk) !rst_n || !track_q || ahead_q < count);

  a_tracked_order :
  assert property (@(posedge clk) !rst_n || !track_q || ahead_q != 0 || empty || pop_data == value_q);

endmodule
