// ============================================================================
// shn_llc_trk_word.v : tracker entry word, byte and poison state
// ============================================================================

module shn_llc_trk_word #(
    parameter NUM_SETS     = 512,
    parameter NUM_WAYS     = 16,
    parameter LINE_BYTES   = 64,
    parameter NUM_CLIENTS  = 32,
    parameter NUM_TRACKERS = 48,
    parameter PADDR_WIDTH  = 48
) (
    clk,
    rst_n,
    alloc,
    alloc_idx,
    vpz_take,
    op_all,
    wmask_all,
    vact_all,
    err_owned_all,
    mnt_vec,
    main_done,
    tp_up_valid,
    tp_up_trk,
    tp_up_next,
    tp_up_fwd_words,
    tp_up_vic_act,
    tp_up_vic_owned,
    dp_res_valid,
    dp_res_trk,
    dp_res_kind,
    dp_res_poison,
    oe_done_valid,
    oe_done_trk,
    oe_done_sown_valid,
    oe_done_sown,
    oe_left_valid,
    oe_left_trk,
    oe_left_words,
    an_rsp_valid,
    an_rsp_trk,
    an_rsp_op,
    an_rsp_wmask,
    an_dat_valid,
    an_dat_trk,
    an_dat_keeps,
    pl_valid,
    pl_trk,
    pl_chunk,
    pl_be,
    pz_valid,
    pz_trk,
    pz_gran,
    ax_valid,
    ax_trk,
    ax_words,
    bt_valid,
    bt_trk,
    bt_chunk,
    bt_poison,
    bt_err,
    be_all,
    fwd_all,
    notown_all,
    keeps_all,
    sown_all,
    fill_err_all,
    fpois_all,
    dpois_all,
    apois_all,
    vowned_all,
    vmiss_all,
    fmode_all
);

  `include "shn_msg.vh"
  `include "shn_cfg.vh"
  `include "shn_core.vh"

  localparam NT = NUM_TRACKERS;

  // ---------------------------------------------------------------------------
  // Ports
  // ---------------------------------------------------------------------------
  input wire clk;
  input wire rst_n;

  input wire alloc;
  input wire [TRK_W-1:0] alloc_idx;
  input wire [NT-1:0] vpz_take;
  input wire [NT*3-1:0] op_all;
  input wire [NT*WORDS-1:0] wmask_all;
  input wire [NT-1:0] vact_all;
  input wire [NT-1:0] err_owned_all;
  input wire [NT-1:0] mnt_vec;
  input wire [NT-1:0] main_done;

  input wire tp_up_valid;
  input wire [TRK_W-1:0] tp_up_trk;
  input wire [NX_W-1:0] tp_up_next;
  input wire [WORDS-1:0] tp_up_fwd_words;
  input wire tp_up_vic_act;
  input wire [WORDS-1:0] tp_up_vic_owned;

  input wire dp_res_valid;
  input wire [TRK_W-1:0] dp_res_trk;
  input wire [DK_W-1:0] dp_res_kind;
  input wire [GRANULES-1:0] dp_res_poison;

  input wire oe_done_valid;
  input wire [TRK_W-1:0] oe_done_trk;
  input wire oe_done_sown_valid;
  input wire [CLIENT_W-1:0] oe_done_sown;
  input wire oe_left_valid;
  input wire [TRK_W-1:0] oe_left_trk;
  input wire [WORDS-1:0] oe_left_words;

  input wire an_rsp_valid;
  input wire [TRK_W-1:0] an_rsp_trk;
  input wire [3:0] an_rsp_op;
  input wire [WORDS-1:0] an_rsp_wmask;
  input wire an_dat_valid;
  input wire [TRK_W-1:0] an_dat_trk;
  input wire an_dat_keeps;
  input wire pl_valid;
  input wire [TRK_W-1:0] pl_trk;
  input wire [CHUNK_IDX_W-1:0] pl_chunk;
  input wire [31:0] pl_be;
  input wire pz_valid;
  input wire [TRK_W-1:0] pz_trk;
  input wire [GRANULES-1:0] pz_gran;
  input wire ax_valid;
  input wire [TRK_W-1:0] ax_trk;
  input wire [WORDS-1:0] ax_words;
  input wire bt_valid;
  input wire [TRK_W-1:0] bt_trk;
  input wire [CHUNK_IDX_W-1:0] bt_chunk;
  input wire [3:0] bt_poison;
  input wire bt_err;

  output wire [NT*LINE_BYTES-1:0] be_all;
  output wire [NT*WORDS-1:0] fwd_all;
  output wire [NT*WORDS-1:0] notown_all;
  output wire [NT-1:0] keeps_all;
  output wire [NT*CLIENT_W-1:0] sown_all;
  output wire [NT-1:0] fill_err_all;
  output wire [NT*GRANULES-1:0] fpois_all;
  output wire [NT*GRANULES-1:0] dpois_all;
  output wire [NT*GRANULES-1:0] apois_all;
  output wire [NT*WORDS-1:0] vowned_all;
  output wire [NT*WORDS-1:0] vmiss_all;
  output wire [NT-1:0] fmode_all;

  // ---------------------------------------------------------------------------
  // Word state
  // ---------------------------------------------------------------------------
  reg [LINE_BYTES-1:0] be_q[0:NT-1];
  reg [WORDS-1:0] fwd_q[0:NT-1];
  reg [WORDS-1:0] notown_q[0:NT-1];
  reg [WORDS-1:0] rx_q[0:NT-1];
  reg keeps_q[0:NT-1];
  reg sown_valid_q[0:NT-1];
  reg [CLIENT_W-1:0] sown_q[0:NT-1];
  reg fill_err_q[0:NT-1];
  reg [GRANULES-1:0] fpois_q[0:NT-1];
  reg [GRANULES-1:0] dpois_q[0:NT-1];
  reg [GRANULES-1:0] apois_q[0:NT-1];
  reg [WORDS-1:0] vowned_q[0:NT-1];

  `include "shn_gran.vh"

  function automatic [WORDS-1:0] full_words;
    input [LINE_BYTES-1:0] bytes;
    integer w;
    begin
      for (w = 0; w < WORDS; w = w + 1) begin
        full_words[w] = &bytes[4*w+:4];
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Missing words and poison
  // ---------------------------------------------------------------------------
  reg [WORDS-1:0] fwd_miss[0:NT-1];
  reg [WORDS-1:0] fwd_nodata[0:NT-1];
  reg [GRANULES-1:0] short_gran[0:NT-1];
  reg [GRANULES-1:0] pz_add[0:NT-1];
  reg [GRANULES-1:0] short_add[0:NT-1];
  reg [GRANULES-1:0] apois_add[0:NT-1];
  reg [GRANULES-1:0] dpois_add[0:NT-1];
  reg [2:0] op[0:NT-1];
  reg [WORDS-1:0] wmask[0:NT-1];
  integer s;

  always @(*) begin
    for (s = 0; s < NT; s = s + 1) begin
      op[s] = op_all[s*3+:3];
      wmask[s] = wmask_all[s*WORDS+:WORDS];
      fwd_miss[s] = fwd_q[s] & ~rx_q[s] & ~notown_q[s];
      // words whose data an answer need not carry
      case (op[s])
        REQ_O:   fwd_nodata[s] = wmask[s];
        REQ_WT:  fwd_nodata[s] = full_words(be_q[s]);
        default: fwd_nodata[s] = {WORDS{1'b0}};
      endcase
      short_gran[s] = word_gran(fwd_miss[s] & ~fwd_nodata[s]);
      if (mnt_vec[s] || err_owned_all[s]) begin
        short_gran[s] = {GRANULES{1'b0}};
      end
      // Owner poison is dropped on a granule that the ReqWT payload covers in
      // every byte, because the commit replaces all of its data.
      pz_add[s] = {GRANULES{1'b0}};
      if (pz_valid && (pz_trk == s[TRK_W-1:0])) begin
        if ((pl_valid && (pl_trk == s[TRK_W-1:0])) || (op[s] != REQ_WT)) begin
          pz_add[s] = pz_gran;
        end else begin
          pz_add[s] = pz_gran & ~full_gran(be_q[s]);
        end
      end

      // answer poison for the commit pass and the response
      // A ReqO or ReqO+data writes owner IDs into its named words, so the
      // poison of its answers, marked or lost, is not stored in a granule it
      // names whole. The response still carries all of it.
      short_add[s] = main_done[s] ? short_gran[s] : {GRANULES{1'b0}};
      apois_add[s] = pz_add[s] | short_add[s];
      dpois_add[s] = {GRANULES{1'b0}};
      if ((op[s] == REQ_O) || (op[s] == REQ_ODATA)) begin
        apois_add[s] = (pz_add[s] | short_add[s]) & ~pair_gran(wmask[s]);
        dpois_add[s] = pz_add[s] | short_add[s];
      end
      if (dp_res_valid && (dp_res_trk == s[TRK_W-1:0]) && (dp_res_kind == DK_LBUF)) begin
        dpois_add[s] = dpois_add[s] | (dp_res_poison & word_gran(wmask[s] & ~fwd_q[s]));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Word update
  // ---------------------------------------------------------------------------
  integer i;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 0; i < NT; i = i + 1) begin
        be_q[i]         <= {LINE_BYTES{1'b0}};
        fwd_q[i]        <= {WORDS{1'b0}};
        notown_q[i]     <= {WORDS{1'b0}};
        rx_q[i]         <= {WORDS{1'b0}};
        keeps_q[i]      <= 1'b0;
        sown_valid_q[i] <= 1'b0;
        sown_q[i]       <= {CLIENT_W{1'b0}};
        fill_err_q[i]   <= 1'b0;
        fpois_q[i]      <= {GRANULES{1'b0}};
        dpois_q[i]      <= {GRANULES{1'b0}};
        apois_q[i]      <= {GRANULES{1'b0}};
        vowned_q[i]     <= {WORDS{1'b0}};
      end
    end else begin
      for (i = 0; i < NT; i = i + 1) begin

        // answers
        // A NotOwner to a victim RvkO is poisoned in the victim buffer only.
        // Recording it here would poison the same words of the miss line.
        if (an_rsp_valid && (an_rsp_trk == i[TRK_W-1:0]) && (an_rsp_op == RSP_NOTOWNER) &&
            !vact_all[i]) begin
          notown_q[i] <= notown_q[i] | an_rsp_wmask;
        end
        if (an_rsp_valid && (an_rsp_trk == i[TRK_W-1:0])) begin
          rx_q[i] <= rx_q[i] | ((an_rsp_op == RSP_NOTOWNER) ? an_rsp_wmask : {WORDS{1'b0}}) |
                     ((ax_valid && (ax_trk == i[TRK_W-1:0])) ? ax_words : {WORDS{1'b0}});
        end else if (ax_valid && (ax_trk == i[TRK_W-1:0])) begin
          rx_q[i] <= rx_q[i] | ax_words;
        end else if (vpz_take[i]) begin
          rx_q[i] <= rx_q[i] | vmiss_all[i*WORDS+:WORDS];
        end
        if (an_dat_valid && (an_dat_trk == i[TRK_W-1:0]) && an_dat_keeps) begin
          keeps_q[i] <= 1'b1;
        end

        // owner engine
        if (oe_done_valid && (oe_done_trk == i[TRK_W-1:0]) && oe_done_sown_valid) begin
          sown_valid_q[i] <= 1'b1;
          sown_q[i]       <= oe_done_sown;
        end
        if (oe_left_valid && (oe_left_trk == i[TRK_W-1:0])) begin
          fwd_q[i] <= fwd_q[i] & ~oe_left_words;
        end

        // poisoned payload and owner data, and words an answer left out
        apois_q[i] <= apois_q[i] | apois_add[i];
        dpois_q[i] <= dpois_q[i] | dpois_add[i];

        // fill beats
        if (bt_valid && (bt_trk == i[TRK_W-1:0])) begin
          fpois_q[i][bt_chunk*4+:4] <= fpois_q[i][bt_chunk*4+:4] | bt_poison | {4{bt_err}};
          if (bt_err) begin
            fill_err_q[i] <= 1'b1;
          end
        end

        // payload flits
        if (pl_valid && (pl_trk == i[TRK_W-1:0])) begin
          be_q[i][pl_chunk*32+:32] <= be_q[i][pl_chunk*32+:32] | pl_be;
        end

        // A forwarded word that no answer carried counts as answered. Its
        // granule is poisoned, and the line buffer holds zeros for it. A
        // maintenance revocation treats it as NotOwner.
        if (main_done[i] && mnt_vec[i] && !err_owned_all[i] && (fwd_miss[i] != {WORDS{1'b0}})) begin
          notown_q[i] <= notown_q[i] | fwd_miss[i];
        end

        // T3 wait
        if (tp_up_valid && (tp_up_trk == i[TRK_W-1:0]) && (tp_up_next == NX_WAIT)) begin
          fwd_q[i]    <= tp_up_fwd_words;
          notown_q[i] <= {WORDS{1'b0}};
          rx_q[i]     <= {WORDS{1'b0}};
          if (tp_up_vic_act) begin
            vowned_q[i] <= tp_up_vic_owned;
          end
        end
      end

      // allocation
      if (alloc) begin
        be_q[alloc_idx]         <= {LINE_BYTES{1'b0}};
        fwd_q[alloc_idx]        <= {WORDS{1'b0}};
        notown_q[alloc_idx]     <= {WORDS{1'b0}};
        rx_q[alloc_idx]         <= {WORDS{1'b0}};
        keeps_q[alloc_idx]      <= 1'b0;
        sown_valid_q[alloc_idx] <= 1'b0;
        fill_err_q[alloc_idx]   <= 1'b0;
        fpois_q[alloc_idx]      <= {GRANULES{1'b0}};
        dpois_q[alloc_idx]      <= {GRANULES{1'b0}};
        apois_q[alloc_idx]      <= {GRANULES{1'b0}};
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Field views
  // ---------------------------------------------------------------------------
  genvar e;
  generate
    for (e = 0; e < NT; e = e + 1) begin : g_view
      assign be_all[e*LINE_BYTES+:LINE_BYTES] = be_q[e];
      assign fwd_all[e*WORDS+:WORDS] = fwd_q[e];
      assign notown_all[e*WORDS+:WORDS] = notown_q[e];
      assign keeps_all[e] = keeps_q[e] && sown_valid_q[e];
      assign sown_all[e*CLIENT_W+:CLIENT_W] = sown_q[e];
      assign fill_err_all[e] = fill_err_q[e];
      assign fpois_all[e*GRANULES+:GRANULES] = fpois_q[e];
      assign dpois_all[e*GRANULES+:GRANULES] = dpois_q[e];
      assign apois_all[e*GRANULES+:GRANULES] = apois_q[e];
      assign vowned_all[e*WORDS+:WORDS] = vowned_q[e];
      assign vmiss_all[e*WORDS+:WORDS] = vowned_q[e] & ~rx_q[e];
      assign fmode_all[e] = vact_all[e] ? (vowned_q[e] != {WORDS{1'b0}}) :
                                          (fwd_q[e] != {WORDS{1'b0}});
    end
  endgenerate

endmodule
