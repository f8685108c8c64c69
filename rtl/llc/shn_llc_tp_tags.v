// ============================================================================
// shn_llc_tp_tags.v : tag and PLRU RAMs with the reset walk
// ============================================================================

module shn_llc_tp_tags #(
    parameter NUM_SETS     = 512,
    parameter NUM_WAYS     = 16,
    parameter LINE_BYTES   = 64,
    parameter NUM_CLIENTS  = 32,
    parameter NUM_TRACKERS = 48,
    parameter PADDR_WIDTH  = 48
) (
    clk,
    rst_n,
    tk_iss_valid,
    iss_set,
    t1_valid,
    t3_set,
    t3_write,
    b1_tag,
    b1_plru,
    init_done,
    tag_we,
    wset_t3,
    tag_rrow,
    plru_rrow
);

  `include "shn_cfg.vh"
  `include "shn_state.vh"

  localparam PLRU_W = NUM_WAYS - 1;
  localparam TE_W = TAG_W + WORDS + LS_W + 2;
  localparam TAG_ROW_W = NUM_WAYS * TE_W;
  localparam TAG_GROUPS = (NUM_WAYS > 8) ? NUM_WAYS / 8 : 1;
  localparam GROUP_W = TAG_ROW_W / TAG_GROUPS;
  localparam integer LAST_SET_I = NUM_SETS - 1;
  localparam [SET_W-1:0] LAST_SET = LAST_SET_I[SET_W-1:0];

  // ---------------------------------------------------------------------------
  // Ports
  // ---------------------------------------------------------------------------
  input wire clk;
  input wire rst_n;
  input wire tk_iss_valid;
  input wire [SET_W-1:0] iss_set;
  input wire t1_valid;
  input wire [SET_W-1:0] t3_set;
  input wire t3_write;
  input wire [TAG_ROW_W-1:0] b1_tag;
  input wire [PLRU_W-1:0] b1_plru;

  output wire init_done;
  output wire tag_we;
  output wire [SET_W-1:0] wset_t3;
  output wire [TAG_ROW_W-1:0] tag_rrow;
  output wire [PLRU_W-1:0] plru_rrow;

  // ---------------------------------------------------------------------------
  // Tag walk after reset
  // ---------------------------------------------------------------------------
  reg init_done_q;
  reg [SET_W-1:0] init_set_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_done_q <= 1'b0;
      init_set_q  <= {SET_W{1'b0}};
    end else if (!init_done_q) begin
      init_set_q <= init_set_q + 1'b1;
      if (init_set_q == LAST_SET) begin
        init_done_q <= 1'b1;
      end
    end
  end

  assign init_done = init_done_q;

  // The walk after reset clears every set before the first request issues.
  assign tag_we = !init_done_q || t3_write;
  assign wset_t3 = init_done_q ? t3_set : init_set_q;

  // ---------------------------------------------------------------------------
  // Set registers and RAMs
  // ---------------------------------------------------------------------------
  // The set index is registered once more for each group of eight tag ways
  // and for the PLRU RAM. One flop for all of them would drive the read
  // address pins of every tag and PLRU macro. The copies are kept apart in
  // synthesis, which would otherwise merge them.
  reg [SET_W-1:0] plru_rset_q;

  (* keep *)
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      plru_rset_q <= {SET_W{1'b0}};
    end else if (tk_iss_valid) begin
      plru_rset_q <= iss_set;
    end
  end

  // The T3 write is registered and reaches the tag and PLRU RAMs one cycle
  // later, so no input of the unit reaches a write pin. The B1 registers hold
  // the written rows, which are zero through the walk because no pass writes
  // before it ends. Enable and set are registered per RAM group.
  reg plru_we_q;
  reg [SET_W-1:0] plru_wset_q;

  (* keep *)
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      plru_we_q   <= 1'b0;
      plru_wset_q <= {SET_W{1'b0}};
    end else begin
      plru_we_q   <= tag_we;
      plru_wset_q <= wset_t3;
    end
  end

  genvar group;
  generate
    for (group = 0; group < TAG_GROUPS; group = group + 1) begin : g_tag
      reg [SET_W-1:0] rset_q;
      reg             we_q;
      reg [SET_W-1:0] wset_q;

      (* keep *)
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          rset_q <= {SET_W{1'b0}};
        end else if (tk_iss_valid) begin
          rset_q <= iss_set;
        end
      end

      (* keep *)
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          we_q   <= 1'b0;
          wset_q <= {SET_W{1'b0}};
        end else begin
          we_q   <= tag_we;
          wset_q <= wset_t3;
        end
      end

      shn_ram_1r1w #(
          .DEPTH  (NUM_SETS),
          .WIDTH  (GROUP_W),
          .WMASK_W(1)
      ) u_tag_ram (
          .clk  (clk),
          .re   (t1_valid),
          .raddr(rset_q),
          .rdata(tag_rrow[group*GROUP_W+:GROUP_W]),
          .we   (we_q),
          .waddr(wset_q),
          .wdata(b1_tag[group*GROUP_W+:GROUP_W]),
          .wmask(1'b1)
      );
    end
  endgenerate

  shn_ram_1r1w #(
      .DEPTH  (NUM_SETS),
      .WIDTH  (PLRU_W),
      .WMASK_W(1)
  ) u_plru_ram (
      .clk  (clk),
      .re   (t1_valid),
      .raddr(plru_rset_q),
      .rdata(plru_rrow),
      .we   (plru_we_q),
      .waddr(plru_wset_q),
      .wdata(b1_plru),
      .wmask(1'b1)
  );

endmodule
