// ============================================================================
// shn_llc_maint.v : per-slice maintenance sequencer
// ============================================================================

module shn_llc_maint #(
    parameter NUM_SETS       = 512,
    parameter NUM_WAYS       = 16,
    parameter LINE_BYTES     = 64,
    parameter NUM_CLIENTS    = 32,
    parameter NUM_TRACKERS   = 48,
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
    tk_mnt_done_err,
    tp_lost_valid,
    tp_lost_set,
    tp_lost_way,
    tp_lost_owned,
    tp_lost_dirty,
    dp_res_valid,
    dp_res_kind,
    dp_res_vote,
    cm_valid_t3,
    cm_trk_t3,
    cm_src_t3,
    cm_op_t3,
    cm_set_t3,
    cm_wmask_t3,
    tp_up_next,
    rg_lost_valid,
    rg_lost_set,
    rg_lost_words,
    rg_lost_owners,
    log_lost_valid,
    log_lost_set,
    log_lost_way,
    log_lost_dirty,
    log_lost_words,
    log_lost_owners,
    log_wbl_valid,
    log_wbl_client,
    log_wbl_trk
);

  `include "shn_msg.vh"
  `include "shn_core.vh"
  `include "shn_state.vh"

  localparam LINE_SHIFT = (LINE_BYTES == 128) ? 7 : 6;
  localparam LADDR_W = PADDR_WIDTH - LINE_SHIFT;
  localparam SET_W = (NUM_SETS > 1) ? $clog2(NUM_SETS) : 1;
  localparam WAY_W = $clog2(NUM_WAYS);
  localparam FLIGHT_W = $clog2(MAINT_INFLIGHT + 1);
  localparam WORDS = LINE_BYTES / 4;
  localparam CLIENT_W = (NUM_CLIENTS > 1) ? $clog2(NUM_CLIENTS) : 1;
  localparam TRK_W = $clog2(NUM_TRACKERS);
  localparam LOST_ENT_W = SET_W + WAY_W + WORDS + 1;

  localparam [1:0] ACT_INV = 2'd2;
  localparam [1:0] SCOPE_ADDR = 2'd0;
  localparam [1:0] SCOPE_ALL = 2'd2;

  localparam integer SET_LAST_I = NUM_SETS - 1;
  localparam integer WAY_LAST_I = NUM_WAYS - 1;
  localparam [SET_W-1:0] SET_LAST = SET_LAST_I[SET_W-1:0];
  localparam [WAY_W-1:0] WAY_LAST = WAY_LAST_I[WAY_W-1:0];
  localparam [FLIGHT_W-1:0] FLIGHT_MAX = MAINT_INFLIGHT;
  localparam [OWNID_W:0] CLIENT_END = NUM_CLIENTS[OWNID_W:0];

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

  input wire tp_lost_valid;
  input wire [SET_W-1:0] tp_lost_set;
  input wire [WAY_W-1:0] tp_lost_way;
  input wire [WORDS-1:0] tp_lost_owned;
  input wire tp_lost_dirty;
  input wire dp_res_valid;
  input wire [DK_W-1:0] dp_res_kind;
  input wire [WORDS*OWNID_W-1:0] dp_res_vote;

  input wire cm_valid_t3;
  input wire [TRK_W-1:0] cm_trk_t3;
  input wire [CLIENT_W-1:0] cm_src_t3;
  input wire [2:0] cm_op_t3;
  input wire [SET_W-1:0] cm_set_t3;
  input wire [WORDS-1:0] cm_wmask_t3;
  input wire [NX_W-1:0] tp_up_next;

  input wire rg_lost_valid;
  input wire [SET_W-1:0] rg_lost_set;
  input wire [WORDS-1:0] rg_lost_words;
  input wire [NUM_CLIENTS-1:0] rg_lost_owners;

  output reg log_lost_valid;
  output reg [SET_W-1:0] log_lost_set;
  output reg [WAY_W-1:0] log_lost_way;
  output reg log_lost_dirty;
  output reg [WORDS-1:0] log_lost_words;
  output reg [NUM_CLIENTS-1:0] log_lost_owners;
  output reg log_wbl_valid;
  output reg [CLIENT_W-1:0] log_wbl_client;
  output reg [TRK_W-1:0] log_wbl_trk;

  function automatic [NUM_CLIENTS-1:0] client_bit;
    input [CLIENT_W-1:0] id;
    begin
      client_bit = {{(NUM_CLIENTS - 1) {1'b0}}, 1'b1} << id;
    end
  endfunction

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

  // ---------------------------------------------------------------------------
  // Dropped way log
  // ---------------------------------------------------------------------------
  // Data results leave in command order, so the oldest drop owns the next
  // DK_LOST result. Each drop is a line operation that waits for its read, so
  // MAINT_INFLIGHT entries are enough.
  wire lost_pop = dp_res_valid && (dp_res_kind == DK_LOST);
  wire [LOST_ENT_W-1:0] lost_head;
  wire lost_full_unused;
  wire lost_empty_unused;
  wire [FLIGHT_W-1:0] lost_count_unused;

  shn_fifo #(
      .DEPTH(MAINT_INFLIGHT),
      .WIDTH(LOST_ENT_W)
  ) u_lost_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (tp_lost_valid),
      .push_data({tp_lost_set, tp_lost_way, tp_lost_owned, tp_lost_dirty}),
      .pop      (lost_pop),
      .pop_data (lost_head),
      .full     (lost_full_unused),
      .empty    (lost_empty_unused),
      .count    (lost_count_unused)
  );

  // owner IDs of the dropped words
  reg lost_rd_valid_q;
  reg [SET_W-1:0] lost_rd_set_q;
  reg [WAY_W-1:0] lost_rd_way_q;
  reg [WORDS-1:0] lost_rd_words_q;
  reg lost_rd_dirty_q;
  reg [WORDS*OWNID_W-1:0] lost_rd_vote_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lost_rd_valid_q <= 1'b0;
      lost_rd_set_q   <= {SET_W{1'b0}};
      lost_rd_way_q   <= {WAY_W{1'b0}};
      lost_rd_words_q <= {WORDS{1'b0}};
      lost_rd_dirty_q <= 1'b0;
      lost_rd_vote_q  <= {(WORDS * OWNID_W) {1'b0}};
    end else begin
      lost_rd_valid_q <= lost_pop;
      if (lost_pop) begin
        {lost_rd_set_q, lost_rd_way_q, lost_rd_words_q, lost_rd_dirty_q} <= lost_head;
        lost_rd_vote_q <= dp_res_vote;
      end
    end
  end

  // client vector, without IDs of NUM_CLIENTS or more
  reg [NUM_CLIENTS-1:0] lost_owners;
  integer w;
  always @(*) begin
    lost_owners = {NUM_CLIENTS{1'b0}};
    for (w = 0; w < WORDS; w = w + 1) begin
      if (lost_rd_words_q[w] && ({1'b0, lost_rd_vote_q[w*OWNID_W+:OWNID_W]} < CLIENT_END)) begin
        lost_owners = lost_owners | client_bit(lost_rd_vote_q[w*OWNID_W+:CLIENT_W]);
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      log_lost_valid  <= 1'b0;
      log_lost_set    <= {SET_W{1'b0}};
      log_lost_way    <= {WAY_W{1'b0}};
      log_lost_dirty  <= 1'b0;
      log_lost_words  <= {WORDS{1'b0}};
      log_lost_owners <= {NUM_CLIENTS{1'b0}};
    end else begin
      log_lost_valid <= lost_rd_valid_q;
      if (lost_rd_valid_q) begin
        log_lost_set    <= lost_rd_set_q;
        log_lost_way    <= lost_rd_way_q;
        log_lost_dirty  <= lost_rd_dirty_q;
        log_lost_words  <= lost_rd_words_q;
        log_lost_owners <= lost_owners;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Writebacks of lost words
  // ---------------------------------------------------------------------------
  // A reported ReqWB that completes in its pass wrote nothing. It is matched
  // against the log as it stood in the cycle of its report. The log comes
  // from the register block, so it is registered here first.
  wire wb_none = cm_valid_t3 && (cm_op_t3 == REQ_WB) && (tp_up_next == NX_RSP);

  reg wb_valid_q;
  reg [TRK_W-1:0] wb_trk_q;
  reg [CLIENT_W-1:0] wb_src_q;
  reg [SET_W-1:0] wb_set_q;
  reg [WORDS-1:0] wb_wmask_q;
  reg rg_valid_q;
  reg [SET_W-1:0] rg_set_q;
  reg [WORDS-1:0] rg_words_q;
  reg [NUM_CLIENTS-1:0] rg_owners_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wb_valid_q  <= 1'b0;
      wb_trk_q    <= {TRK_W{1'b0}};
      wb_src_q    <= {CLIENT_W{1'b0}};
      wb_set_q    <= {SET_W{1'b0}};
      wb_wmask_q  <= {WORDS{1'b0}};
      rg_valid_q  <= 1'b0;
      rg_set_q    <= {SET_W{1'b0}};
      rg_words_q  <= {WORDS{1'b0}};
      rg_owners_q <= {NUM_CLIENTS{1'b0}};
    end else begin
      wb_valid_q  <= wb_none;
      rg_valid_q  <= rg_lost_valid;
      rg_set_q    <= rg_lost_set;
      rg_words_q  <= rg_lost_words;
      rg_owners_q <= rg_lost_owners;
      if (wb_none) begin
        wb_trk_q   <= cm_trk_t3;
        wb_src_q   <= cm_src_t3;
        wb_set_q   <= cm_set_t3;
        wb_wmask_q <= cm_wmask_t3;
      end
    end
  end

  wire wb_owner_hit = (client_bit(wb_src_q) & rg_owners_q) != {NUM_CLIENTS{1'b0}};
  wire wb_word_hit = (wb_wmask_q & rg_words_q) != {WORDS{1'b0}};
  wire wb_match = wb_valid_q && rg_valid_q && (wb_set_q == rg_set_q) && wb_owner_hit && wb_word_hit;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      log_wbl_valid  <= 1'b0;
      log_wbl_client <= {CLIENT_W{1'b0}};
      log_wbl_trk    <= {TRK_W{1'b0}};
    end else begin
      log_wbl_valid <= wb_match;
      if (wb_match) begin
        log_wbl_client <= wb_src_q;
        log_wbl_trk    <= wb_trk_q;
      end
    end
  end

endmodule
