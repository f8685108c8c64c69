// ============================================================================
// shn_llc_maint.v : per-slice maintenance sequencer
// ============================================================================

module shn_llc_maint #(
    parameter NUM_SETS       = 512,
    parameter NUM_WAYS       = 16,
    parameter LINE_BYTES     = 64,
    parameter PADDR_WIDTH    = 48,
    parameter MAINT_INFLIGHT = 4
) (
    clk,
    rst_n,
    mt_start,
    mt_action,
    mt_scope,
    mt_laddr,
    mt_set,
    mt_way,
    mt_done,
    mt_err,
    mn_req_valid,
    mn_req_ready,
    mn_req_inv,
    mn_req_setway,
    mn_req_laddr,
    mn_req_way,
    tk_mnt_done_valid,
    tk_mnt_done_err
);

  localparam LINE_SHIFT = (LINE_BYTES == 128) ? 7 : 6;
  localparam LADDR_W = PADDR_WIDTH - LINE_SHIFT;
  localparam SET_W = (NUM_SETS > 1) ? $clog2(NUM_SETS) : 1;
  localparam WAY_W = $clog2(NUM_WAYS);
  localparam FLIGHT_W = $clog2(MAINT_INFLIGHT + 1);

  localparam [1:0] ACT_INV = 2'd2;
  localparam [1:0] SCOPE_ADDR = 2'd0;
  localparam [1:0] SCOPE_ALL = 2'd2;

  localparam integer SET_LAST_I = NUM_SETS - 1;
  localparam integer WAY_LAST_I = NUM_WAYS - 1;
  localparam [SET_W-1:0] SET_LAST = SET_LAST_I[SET_W-1:0];
  localparam [WAY_W-1:0] WAY_LAST = WAY_LAST_I[WAY_W-1:0];
  localparam [FLIGHT_W-1:0] FLIGHT_MAX = MAINT_INFLIGHT;

  // ---------------------------------------------------------------------------
  // Ports
  // ---------------------------------------------------------------------------

  input wire clk;
  input wire rst_n;

  input wire mt_start;
  input wire [1:0] mt_action;
  input wire [1:0] mt_scope;
  input wire [LADDR_W-1:0] mt_laddr;
  input wire [SET_W-1:0] mt_set;
  input wire [WAY_W-1:0] mt_way;
  output reg mt_done;
  output reg mt_err;

  output wire mn_req_valid;
  input wire mn_req_ready;
  output wire mn_req_inv;
  output wire mn_req_setway;
  output wire [LADDR_W-1:0] mn_req_laddr;
  output wire [WAY_W-1:0] mn_req_way;

  input wire tk_mnt_done_valid;
  input wire tk_mnt_done_err;

  // ---------------------------------------------------------------------------
  // Command state
  // ---------------------------------------------------------------------------

  reg busy_q;
  reg inv_q;
  reg setway_q;
  reg walk_q;
  reg more_q;
  reg err_q;
  reg [LADDR_W-1:0] laddr_q;
  reg [SET_W-1:0] set_q;
  reg [WAY_W-1:0] way_q;
  reg [FLIGHT_W-1:0] flight_q;

  wire issue = mn_req_valid && mn_req_ready;
  wire walk_end = (set_q == SET_LAST) && (way_q == WAY_LAST);
  wire [FLIGHT_W-1:0] flight_next = flight_q + {{(FLIGHT_W - 1) {1'b0}}, issue} -
      {{(FLIGHT_W - 1) {1'b0}}, tk_mnt_done_valid};
  wire finish = busy_q && !more_q && (flight_next == {FLIGHT_W{1'b0}}) && !mt_start;

  assign mn_req_valid  = busy_q && more_q && (flight_q != FLIGHT_MAX);
  assign mn_req_inv    = inv_q;
  assign mn_req_setway = setway_q;
  assign mn_req_laddr  = setway_q ? {{(LADDR_W - SET_W) {1'b0}}, set_q} : laddr_q;
  assign mn_req_way    = way_q;

  // A walk steps the set first, so back-to-back operations never meet the
  // set spacing of the tag pipeline.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q   <= 1'b0;
      inv_q    <= 1'b0;
      setway_q <= 1'b0;
      walk_q   <= 1'b0;
      more_q   <= 1'b0;
      err_q    <= 1'b0;
      laddr_q  <= {LADDR_W{1'b0}};
      set_q    <= {SET_W{1'b0}};
      way_q    <= {WAY_W{1'b0}};
      flight_q <= {FLIGHT_W{1'b0}};
      mt_done  <= 1'b0;
      mt_err   <= 1'b0;
    end else begin
      flight_q <= flight_next;
      mt_done  <= finish;
      mt_err   <= finish && (err_q || (tk_mnt_done_valid && tk_mnt_done_err));

      if (tk_mnt_done_valid && tk_mnt_done_err) begin
        err_q <= 1'b1;
      end

      if (mt_start) begin
        busy_q   <= 1'b1;
        more_q   <= 1'b1;
        err_q    <= 1'b0;
        inv_q    <= (mt_action == ACT_INV);
        setway_q <= (mt_scope != SCOPE_ADDR);
        walk_q   <= (mt_scope == SCOPE_ALL);
        laddr_q  <= mt_laddr;
        set_q    <= (mt_scope == SCOPE_ALL) ? {SET_W{1'b0}} : mt_set;
        way_q    <= (mt_scope == SCOPE_ALL) ? {WAY_W{1'b0}} : mt_way;
      end else begin
        if (issue) begin
          if (!walk_q || walk_end) begin
            more_q <= 1'b0;
          end
          if (set_q == SET_LAST) begin
            set_q <= {SET_W{1'b0}};
            way_q <= way_q + {{(WAY_W - 1) {1'b0}}, 1'b1};
          end else begin
            set_q <= set_q + {{(SET_W - 1) {1'b0}}, 1'b1};
          end
        end
        if (finish) begin
          busy_q <= 1'b0;
        end
      end
    end
  end

endmodule
