// ============================================================================
// shn_llc_tp_dec_upd.v : T3 decision of the commit and install passes
// ============================================================================

module shn_llc_tp_dec_upd #(
    parameter NUM_SETS     = 512,
    parameter NUM_WAYS     = 16,
    parameter LINE_BYTES   = 64,
    parameter NUM_CLIENTS  = 32,
    parameter NUM_TRACKERS = 48,
    parameter PADDR_WIDTH  = 48
) (
    t3_valid,
    t3_pass,
    t3_op,
    t3_wmask,
    t3_tag,
    t3_src,
    t3_be,
    t3_fwd,
    t3_notown,
    t3_keeps,
    t3_sowner,
    t3_wbmiss,
    t3_fill_err,
    t3_fpois,
    t3_apois,
    hit_ent,
    hit_shr,
    wr_en,
    wr_ent,
    wr_shr,
    dp_cmd_valid,
    dp_cmd_op,
    dp_cmd_wmask,
    dp_cmd_be,
    dp_cmd_wpoison,
    dp_cmd_own_mask,
    tp_up_next,
    tp_up_rsp_op,
    tp_up_rsp_err,
    tp_up_hold_words,
    tp_up_way_valid
);

  `include "shn_msg.vh"
  `include "shn_cfg.vh"
  `include "shn_state.vh"
  `include "shn_data.vh"
  `include "shn_core.vh"

  localparam TE_OWN_LSB = TAG_W;
  localparam TE_ST_LSB = TAG_W + WORDS;
  localparam TE_DIRTY = TAG_W + WORDS + LS_W;
  localparam TE_W = TAG_W + WORDS + LS_W + 2;

  // ---------------------------------------------------------------------------
  // Ports
  // ---------------------------------------------------------------------------
  input wire t3_valid;
  input wire [PASS_W-1:0] t3_pass;
  input wire [2:0] t3_op;
  input wire [WORDS-1:0] t3_wmask;
  input wire [TAG_W-1:0] t3_tag;
  input wire [CLIENT_W-1:0] t3_src;
  input wire [LINE_BYTES-1:0] t3_be;
  input wire [WORDS-1:0] t3_fwd;
  input wire [WORDS-1:0] t3_notown;
  input wire t3_keeps;
  input wire [CLIENT_W-1:0] t3_sowner;
  input wire [WORDS-1:0] t3_wbmiss;
  input wire t3_fill_err;
  input wire [GRANULES-1:0] t3_fpois;
  input wire [GRANULES-1:0] t3_apois;
  input wire [TE_W-1:0] hit_ent;
  input wire [NUM_CLIENTS-1:0] hit_shr;

  output reg wr_en;
  output reg [TE_W-1:0] wr_ent;
  output reg [NUM_CLIENTS-1:0] wr_shr;
  output reg dp_cmd_valid;
  output reg [1:0] dp_cmd_op;
  output reg [WORDS-1:0] dp_cmd_wmask;
  output reg [LINE_BYTES-1:0] dp_cmd_be;
  output reg [GRANULES-1:0] dp_cmd_wpoison;
  output reg [WORDS-1:0] dp_cmd_own_mask;
  output reg [NX_W-1:0] tp_up_next;
  output reg [3:0] tp_up_rsp_op;
  output reg [3:0] tp_up_rsp_err;
  output reg [WORDS-1:0] tp_up_hold_words;
  output reg tp_up_way_valid;

  `include "shn_entry.vh"
  `include "shn_gran.vh"

  // ---------------------------------------------------------------------------
  // Line views
  // ---------------------------------------------------------------------------
  wire [NUM_CLIENTS-1:0] t3_src_bit = {{(NUM_CLIENTS - 1) {1'b0}}, 1'b1} << t3_src;
  wire [NUM_CLIENTS-1:0] t3_sown_bit = {{(NUM_CLIENTS - 1) {1'b0}}, 1'b1} << t3_sowner;

  wire [LS_W-1:0] hit_state = hit_ent[TE_ST_LSB+:LS_W];
  wire [WORDS-1:0] hit_owned = hit_ent[TE_OWN_LSB+:WORDS];
  wire hit_dirty = hit_ent[TE_DIRTY];

  reg [LS_W-1:0] n_state;
  reg [WORDS-1:0] n_owned;
  reg [NUM_CLIENTS-1:0] n_shr;
  reg n_dirty;

  // ---------------------------------------------------------------------------
  // Decision
  // ---------------------------------------------------------------------------
  task automatic hit_write;
    begin
      wr_en  = 1'b1;
      wr_ent = make_entry(t3_tag, n_state, n_owned, n_dirty);
      wr_shr = n_shr;
    end
  endtask

  always @(*) begin
    wr_en            = 1'b0;
    wr_ent           = hit_ent;
    wr_shr           = hit_shr;
    n_state          = hit_state;
    n_owned          = hit_owned;
    n_shr            = hit_shr;
    n_dirty          = hit_dirty;

    dp_cmd_valid     = 1'b0;
    dp_cmd_op        = DOP_READ;
    dp_cmd_wmask     = t3_wmask;
    dp_cmd_be        = t3_be;
    dp_cmd_own_mask  = {WORDS{1'b0}};
    dp_cmd_wpoison   = {GRANULES{1'b0}};

    tp_up_next       = NX_RSP;
    tp_up_rsp_op     = RSP_RSPO;
    tp_up_rsp_err    = ERR_NONE;
    tp_up_hold_words = {WORDS{1'b0}};
    tp_up_way_valid  = 1'b0;

    case (t3_pass)
      PASS_COMMIT: begin
        dp_cmd_op       = DOP_WRITE;
        tp_up_way_valid = 1'b1;
        case (t3_op)
          REQ_V: begin
            n_owned        = hit_owned & ~t3_notown;
            n_state        = line_state(n_owned, hit_shr);
            n_dirty        = 1'b1;
            dp_cmd_valid   = 1'b1;
            dp_cmd_wmask   = t3_notown;
            dp_cmd_be      = word_bytes(t3_notown);
            dp_cmd_wpoison = word_gran(t3_notown);
            tp_up_next     = NX_DRSP;
          end
          REQ_S: begin
            n_owned        = {WORDS{1'b0}};
            n_shr          = t3_src_bit | (t3_keeps ? t3_sown_bit : {NUM_CLIENTS{1'b0}});
            n_state        = LS_S;
            n_dirty        = 1'b1;
            dp_cmd_valid   = 1'b1;
            dp_cmd_wmask   = t3_fwd;
            dp_cmd_be      = word_bytes(t3_fwd);
            dp_cmd_wpoison = word_gran(t3_notown);
            tp_up_next     = NX_DRSP;
          end
          REQ_WT: begin
            n_owned        = hit_owned & ~t3_fwd;
            n_state        = line_state(n_owned, hit_shr);
            n_dirty        = 1'b1;
            dp_cmd_valid   = 1'b1;
            dp_cmd_wmask   = t3_wmask | t3_fwd;
            dp_cmd_be      = t3_be | word_bytes(t3_fwd);
            dp_cmd_wpoison = word_gran(t3_notown) & ~full_gran(t3_be);
            tp_up_next     = NX_RSP;
            tp_up_rsp_op   = RSP_RSPWT;
          end
          REQ_WTDATA: begin
            // revoked words go back to the array, then the atomic replays
            n_owned          = hit_owned & ~t3_fwd;
            n_state          = line_state(n_owned, hit_shr);
            n_dirty          = 1'b1;
            dp_cmd_valid     = 1'b1;
            dp_cmd_wmask     = t3_fwd;
            dp_cmd_be        = word_bytes(t3_fwd);
            dp_cmd_wpoison   = word_gran(t3_notown);
            tp_up_next       = NX_PARK;
            tp_up_hold_words = t3_wmask;
          end
          REQ_O, REQ_ODATA: begin
            // words revoked beyond the named ones go back to the array
            n_owned         = (hit_owned & ~t3_fwd) | t3_wmask;
            n_shr           = {NUM_CLIENTS{1'b0}};
            n_state         = LS_O;
            n_dirty         = hit_dirty || ((t3_fwd & ~t3_wmask) != {WORDS{1'b0}});
            dp_cmd_valid    = 1'b1;
            dp_cmd_wmask    = t3_wmask | t3_fwd;
            dp_cmd_be       = word_bytes(t3_fwd & ~t3_wmask);
            dp_cmd_wpoison  = word_gran(t3_notown & ~t3_wmask) | (t3_apois & word_gran(t3_wmask));
            dp_cmd_own_mask = t3_wmask;
            tp_up_next      = (t3_op == REQ_O) ? NX_RSP : NX_DRSP;
            tp_up_rsp_op    = RSP_RSPO;
          end
          OP_MAINT: begin
            // revoked words written, then the replay writes the line back
            n_owned          = hit_owned & ~t3_fwd;
            n_state          = line_state(n_owned, hit_shr);
            n_dirty          = 1'b1;
            dp_cmd_valid     = 1'b1;
            dp_cmd_wmask     = t3_fwd;
            dp_cmd_be        = word_bytes(t3_fwd);
            dp_cmd_wpoison   = word_gran(t3_notown);
            tp_up_next       = NX_PARK;
            tp_up_hold_words = {WORDS{1'b1}};
          end
          default: begin
            // stale ReqWB: words found owned elsewhere are owned again
            n_owned      = hit_owned | t3_wbmiss;
            n_state      = line_state(n_owned, hit_shr);
            tp_up_next   = NX_RSP;
            tp_up_rsp_op = RSP_RSPWB;
          end
        endcase
        hit_write;
      end

      default: begin
        // install pass
        dp_cmd_op       = DOP_WRITE;
        dp_cmd_wmask    = {WORDS{1'b1}};
        dp_cmd_be       = {LINE_BYTES{1'b1}};
        dp_cmd_wpoison  = t3_fpois;
        n_owned         = {WORDS{1'b0}};
        n_shr           = {NUM_CLIENTS{1'b0}};
        n_dirty         = 1'b0;
        tp_up_way_valid = 1'b1;
        if (t3_fill_err) begin
          wr_en         = 1'b1;
          wr_ent        = {TE_W{1'b0}};
          wr_shr        = {NUM_CLIENTS{1'b0}};
          tp_up_next    = (t3_op == REQ_V) ? NX_FREE : NX_RSP;
          tp_up_rsp_op  = RSP_ERR;
          tp_up_rsp_err = ERR_FILL;
        end else begin
          dp_cmd_valid = 1'b1;
          case (t3_op)
            REQ_V: begin
              n_state    = LS_V;
              tp_up_next = NX_FREE;
            end
            REQ_S: begin
              n_shr      = t3_src_bit;
              n_state    = LS_S;
              tp_up_next = NX_DRSP;
            end
            REQ_O, REQ_ODATA: begin
              n_owned         = t3_wmask;
              n_state         = LS_O;
              dp_cmd_own_mask = t3_wmask;
              dp_cmd_wpoison  = t3_fpois & ~pair_gran(t3_wmask);
              tp_up_next      = (t3_op == REQ_O) ? NX_RSP : NX_DRSP;
              tp_up_rsp_op    = RSP_RSPO;
            end
            REQ_WT: begin
              n_state        = LS_V;
              n_dirty        = 1'b1;
              dp_cmd_wpoison = t3_fpois & ~full_gran(t3_be);
              tp_up_next     = NX_RSP;
              tp_up_rsp_op   = RSP_RSPWT;
            end
            default: begin
              n_state          = LS_V;
              tp_up_next       = NX_PARK;
              tp_up_hold_words = {WORDS{1'b1}};
            end
          endcase
          hit_write;
        end
      end
    endcase

    if (!t3_valid) begin
      wr_en        = 1'b0;
      dp_cmd_valid = 1'b0;
    end
  end

endmodule
