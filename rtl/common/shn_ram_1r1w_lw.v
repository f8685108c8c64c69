// ============================================================================
// shn_ram_1r1w_lw.v : one-read one-write RAM with registered write
// ============================================================================

module shn_ram_1r1w_lw #(
    parameter DEPTH   = 64,
    parameter WIDTH   = 32,
    parameter WMASK_W = 1
) (
    input  wire                                         clk,
    input  wire                                         rst_n,
    input  wire                                         re,
    input  wire [((DEPTH > 1) ? $clog2(DEPTH) : 1)-1:0] raddr,
    output wire [                            WIDTH-1:0] rdata,
    input  wire                                         we,
    input  wire [((DEPTH > 1) ? $clog2(DEPTH) : 1)-1:0] waddr,
    input  wire [                            WIDTH-1:0] wdata,
    input  wire [                          WMASK_W-1:0] wmask
);

  localparam ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam LANE_W = WIDTH / WMASK_W;

  // ---------------------------------------------------------------------------
  // Write register
  // ---------------------------------------------------------------------------
  // The write is registered so that every write pin of the RAM starts at a
  // flop, and it reaches the array one cycle after it is presented. A write
  // with no lane set is dropped here. A one-lane store then needs no mask
  // register, which would otherwise drive every mask pin of its macros.
  wire               we_any = we && (wmask != {WMASK_W{1'b0}});
  wire [WMASK_W-1:0] ram_wmask;
  reg                we_q;
  reg  [WMASK_W-1:0] wmask_q;
  reg  [ ADDR_W-1:0] waddr_q;
  reg  [  WIDTH-1:0] wdata_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      we_q    <= 1'b0;
      wmask_q <= {WMASK_W{1'b0}};
      waddr_q <= {ADDR_W{1'b0}};
      wdata_q <= {WIDTH{1'b0}};
    end else begin
      we_q <= we_any;
      if (we_any) begin
        wmask_q <= wmask;
        waddr_q <= waddr;
        wdata_q <= wdata;
      end
    end
  end

  assign ram_wmask = (WMASK_W == 1) ? {WMASK_W{1'b1}} : wmask_q;

  // ---------------------------------------------------------------------------
  // Storage array
  // ---------------------------------------------------------------------------
  wire [WIDTH-1:0] ram_rdata;

  shn_ram_1r1w #(
      .DEPTH  (DEPTH),
      .WIDTH  (WIDTH),
      .WMASK_W(WMASK_W)
  ) u_ram (
      .clk  (clk),
      .re   (re),
      .raddr(raddr),
      .rdata(ram_rdata),
      .we   (we_q),
      .waddr(waddr_q),
      .wdata(wdata_q),
      .wmask(ram_wmask)
  );

  // ---------------------------------------------------------------------------
  // Late-write bypass
  // ---------------------------------------------------------------------------
  // A read in the cycle that the registered write lands misses it, so the
  // written lanes are kept and replace the RAM lanes in the next cycle. Like
  // the RAM output, the result holds while no read is made.
  wire               byp_hit = we_q && (waddr_q == raddr);
  reg  [WMASK_W-1:0] byp_mask_q;
  reg  [  WIDTH-1:0] byp_data_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      byp_mask_q <= {WMASK_W{1'b0}};
      byp_data_q <= {WIDTH{1'b0}};
    end else if (re) begin
      byp_mask_q <= byp_hit ? ram_wmask : {WMASK_W{1'b0}};
      if (byp_hit) begin
        byp_data_q <= wdata_q;
      end
    end
  end

  genvar lane;
  generate
    for (lane = 0; lane < WMASK_W; lane = lane + 1) begin : g_lane
      assign rdata[lane*LANE_W+:LANE_W] = byp_mask_q[lane] ? byp_data_q[lane*LANE_W+:LANE_W] :
          ram_rdata[lane*LANE_W+:LANE_W];
    end
  endgenerate

endmodule
