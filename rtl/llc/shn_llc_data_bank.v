// ============================================================================
// shn_llc_data_bank.v : one data bank with its queue and pipeline
// ============================================================================

module shn_llc_data_bank #(
    parameter ROWS        = 2048,
    parameter CLIENT_W    = 5,
    parameter SLOT_W      = 4,
    parameter QUEUE_DEPTH = 8
) (
    input wire clk,
    input wire rst_n,

    // queue push
    input  wire                    bk_push,
    input  wire [             1:0] bk_push_op,
    input  wire [$clog2(ROWS)-1:0] bk_push_row,
    input  wire [             1:0] bk_push_chunk,
    input  wire [      SLOT_W-1:0] bk_push_slot,
    input  wire [             7:0] bk_push_wmask,
    input  wire [            31:0] bk_push_be,
    input  wire [           255:0] bk_push_wdata,
    input  wire [             7:0] bk_push_own_mask,
    input  wire [    CLIENT_W-1:0] bk_push_owner,
    input  wire                    bk_push_own_check,
    input  wire [             2:0] bk_push_amo_op,
    input  wire                    bk_push_amo_size,
    input  wire [             3:0] bk_push_wpoison,
    output reg                     bk_room,

    // chunk result
    output wire              bk_res_valid,
    output wire [SLOT_W-1:0] bk_res_slot,
    output wire [       1:0] bk_res_chunk,
    output wire [     255:0] bk_res_data,
    output wire [       3:0] bk_res_poison,
    output wire [      39:0] bk_res_vote,
    output wire [       7:0] bk_res_own_match,
    output wire              bk_res_ce,
    output wire              bk_res_ue,
    output reg  [       1:0] bk_res_err_granule,
    output reg  [       7:0] bk_res_syndrome
);

  `include "shn_data.vh"

  localparam ROW_AW = $clog2(ROWS);
  localparam PTR_W = $clog2(QUEUE_DEPTH);
  localparam COUNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam GRAN = DP_CHUNK_GRAN;

  // ---------------------------------------------------------------------------
  // Queue storage
  // ---------------------------------------------------------------------------
  // An entry stays allocated until its operation leaves S2, so S1 and S2 read
  // their fields from here instead of carrying the payload down the pipeline.
  reg [         1:0] q_op       [0:QUEUE_DEPTH-1];
  reg [  ROW_AW-1:0] q_row      [0:QUEUE_DEPTH-1];
  reg [         1:0] q_chunk    [0:QUEUE_DEPTH-1];
  reg [  SLOT_W-1:0] q_slot     [0:QUEUE_DEPTH-1];
  reg [         7:0] q_wmask    [0:QUEUE_DEPTH-1];
  reg [        31:0] q_be       [0:QUEUE_DEPTH-1];
  reg [       255:0] q_wdata    [0:QUEUE_DEPTH-1];
  reg [         7:0] q_own_mask [0:QUEUE_DEPTH-1];
  reg [CLIENT_W-1:0] q_owner    [0:QUEUE_DEPTH-1];
  reg                q_own_check[0:QUEUE_DEPTH-1];
  reg [         2:0] q_amo_op   [0:QUEUE_DEPTH-1];
  reg                q_amo_size [0:QUEUE_DEPTH-1];
  reg [         3:0] q_wpoison  [0:QUEUE_DEPTH-1];

  reg [   PTR_W-1:0] tail_q;
  reg [   PTR_W-1:0] issue_q;
  reg [ COUNT_W-1:0] count_q;
  reg [ COUNT_W-1:0] pending_q;

  always @(posedge clk) begin
    if (bk_push) begin
      q_op[tail_q]        <= bk_push_op;
      q_row[tail_q]       <= bk_push_row;
      q_chunk[tail_q]     <= bk_push_chunk;
      q_slot[tail_q]      <= bk_push_slot;
      q_wmask[tail_q]     <= bk_push_wmask;
      q_be[tail_q]        <= bk_push_be;
      q_wdata[tail_q]     <= bk_push_wdata;
      q_own_mask[tail_q]  <= bk_push_own_mask;
      q_owner[tail_q]     <= bk_push_owner;
      q_own_check[tail_q] <= bk_push_own_check;
      q_amo_op[tail_q]    <= bk_push_amo_op;
      q_amo_size[tail_q]  <= bk_push_amo_size;
      q_wpoison[tail_q]   <= bk_push_wpoison;
    end
  end

  // ---------------------------------------------------------------------------
  // Port arbitration
  // ---------------------------------------------------------------------------
  // The S3 write owns the single port, and the queue head reads in any other
  // cycle. A read-modify-write therefore costs two port cycles.
  reg                 s1_valid_q;
  reg  [   PTR_W-1:0] s1_ptr_q;
  reg                 s2_valid_q;
  reg  [   PTR_W-1:0] s2_ptr_q;
  reg                 s3_write_q;
  reg  [  ROW_AW-1:0] s3_row_q;
  reg  [       255:0] s3_data_q;
  reg  [    GRAN-1:0] s3_poison_q;

  wire                issue = (pending_q != {COUNT_W{1'b0}}) & ~s3_write_q;
  wire [  ROW_AW-1:0] ram_addr = s3_write_q ? s3_row_q : q_row[issue_q];
  wire [DP_ROW_W-1:0] ram_rdata;
  wire [  8*GRAN-1:0] s3_check;

  shn_ram_1rw #(
      .DEPTH(ROWS),
      .WIDTH(DP_ROW_W)
  ) u_ram (
      .clk  (clk),
      .en   (issue | s3_write_q),
      .we   (s3_write_q),
      .addr (ram_addr),
      .wdata({s3_check, s3_data_q}),
      .rdata(ram_rdata)
  );

  // ---------------------------------------------------------------------------
  // Queue pointers
  // ---------------------------------------------------------------------------
  wire [COUNT_W-1:0] count_next = count_q + {{(COUNT_W - 1) {1'b0}}, bk_push} -
      {{(COUNT_W - 1) {1'b0}}, s2_valid_q};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tail_q    <= {PTR_W{1'b0}};
      issue_q   <= {PTR_W{1'b0}};
      count_q   <= {COUNT_W{1'b0}};
      pending_q <= {COUNT_W{1'b0}};
      bk_room   <= 1'b0;
    end else begin
      if (bk_push) tail_q <= tail_q + 1'b1;
      if (issue) issue_q <= issue_q + 1'b1;
      count_q   <= count_next;
      pending_q <= pending_q + {{(COUNT_W - 1) {1'b0}}, bk_push} - {{(COUNT_W - 1) {1'b0}}, issue};
      bk_room   <= (count_next <= QUEUE_DEPTH - DP_ROOM_OPS);
    end
  end

  // ---------------------------------------------------------------------------
  // S1: correct
  // ---------------------------------------------------------------------------
  // An older write to the same row that lands after this read is forwarded:
  // from S3 here, and from S3 again when the operation sits in S2.
  wire [     255:0] fixed;
  wire [  GRAN-1:0] single;
  wire [  GRAN-1:0] double;
  wire [  GRAN-1:0] poisoned;
  wire              unused_poisoned = |poisoned;
  wire [8*GRAN-1:0] syndrome;
  wire              forward_s1 = s3_write_q & (s3_row_q == q_row[s1_ptr_q]);

  genvar g;
  generate
    for (g = 0; g < GRAN; g = g + 1) begin : g_gran
      shn_secded_dec u_dec (
          .dec_data    (ram_rdata[64*g+:64]),
          .dec_check   (ram_rdata[256+8*g+:8]),
          .dec_fixed   (fixed[64*g+:64]),
          .dec_single  (single[g]),
          .dec_double  (double[g]),
          .dec_poison  (poisoned[g]),
          .dec_syndrome(syndrome[8*g+:8])
      );

      shn_secded_enc u_enc (
          .enc_data  (s3_data_q[64*g+:64]),
          .enc_poison(s3_poison_q[g]),
          .enc_check (s3_check[8*g+:8])
      );
    end
  endgenerate

  // Forwarded data has no check bits, so its poison is reported as stored
  // poison would be when read back.
  function automatic [8*GRAN-1:0] poison_syndrome;
    input [GRAN-1:0] poison;
    integer k;
    begin
      for (k = 0; k < GRAN; k = k + 1) begin
        poison_syndrome[8*k+:8] = poison[k] ? ECC_POISON_MASK : 8'd0;
      end
    end
  endfunction

  reg [     255:0] s2_data_q;
  reg [  GRAN-1:0] s2_bad_q;
  reg [  GRAN-1:0] s2_ce_q;
  reg [  GRAN-1:0] s2_ue_q;
  reg [8*GRAN-1:0] s2_syndrome_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
      s3_write_q <= 1'b0;
    end else begin
      s1_valid_q <= issue;
      s2_valid_q <= s1_valid_q;
      s3_write_q <= s2_valid_q & (q_op[s2_ptr_q] != DOP_READ);
    end
  end

  always @(posedge clk) begin
    if (issue) s1_ptr_q <= issue_q;
    if (s1_valid_q) begin
      s2_ptr_q      <= s1_ptr_q;
      s2_data_q     <= forward_s1 ? s3_data_q : fixed;
      s2_bad_q      <= forward_s1 ? s3_poison_q : double;
      s2_ce_q       <= forward_s1 ? {GRAN{1'b0}} : single;
      s2_ue_q       <= forward_s1 ? s3_poison_q : double;
      s2_syndrome_q <= forward_s1 ? poison_syndrome(s3_poison_q) : syndrome;
    end
  end

  // ---------------------------------------------------------------------------
  // S2: merge and atomic
  // ---------------------------------------------------------------------------
  wire            forward_s2 = s3_write_q & (s3_row_q == q_row[s2_ptr_q]);
  wire [   255:0] old_data = forward_s2 ? s3_data_q : s2_data_q;
  wire [GRAN-1:0] old_bad = forward_s2 ? s3_poison_q : s2_bad_q;
  wire [   255:0] new_data;
  wire [GRAN-1:0] new_poison;
  wire [     1:0] s2_op = q_op[s2_ptr_q];
  wire [     7:0] s2_wmask = q_wmask[s2_ptr_q];
  wire [     7:0] s2_own_mask = q_own_mask[s2_ptr_q];
  wire [     7:0] word_whole;

  shn_llc_merge #(
      .CLIENT_W(CLIENT_W)
  ) u_merge (
      .mrg_op        (s2_op),
      .mrg_old       (old_data),
      .mrg_old_bad   (old_bad),
      .mrg_wmask     (s2_wmask),
      .mrg_be        (q_be[s2_ptr_q]),
      .mrg_wdata     (q_wdata[s2_ptr_q]),
      .mrg_own_mask  (s2_own_mask),
      .mrg_owner     (q_owner[s2_ptr_q]),
      .mrg_own_check (q_own_check[s2_ptr_q]),
      .mrg_amo_op    (q_amo_op[s2_ptr_q]),
      .mrg_amo_size  (q_amo_size[s2_ptr_q]),
      .mrg_wpoison   (q_wpoison[s2_ptr_q]),
      .mrg_new       (new_data),
      .mrg_new_poison(new_poison),
      .mrg_own_match (bk_res_own_match),
      .mrg_whole     (word_whole),
      .mrg_vote      (bk_res_vote)
  );

  always @(posedge clk) begin
    if (s2_valid_q) begin
      s3_row_q    <= q_row[s2_ptr_q];
      s3_data_q   <= new_data;
      s3_poison_q <= new_poison;
    end
  end

  // ---------------------------------------------------------------------------
  // S2: chunk result
  // ---------------------------------------------------------------------------
  // A read reports errors in the granules it names. A write rewrites the whole
  // row, so it reports errors in every granule of the row except those it
  // overwrites whole. Those are ignored because the array starts from random
  // contents and a fill writes every granule of its line. Stored poison is
  // reported like any other uncorrectable error.
  reg     [GRAN-1:0] touched;
  reg     [GRAN-1:0] overwritten;
  reg     [GRAN-1:0] counted;
  wire    [GRAN-1:0] ce_seen;
  wire    [GRAN-1:0] ue_seen;
  integer            gran_idx;
  integer            scan;

  always @(*) begin
    for (gran_idx = 0; gran_idx < GRAN; gran_idx = gran_idx + 1) begin
      touched[gran_idx] = |(s2_wmask[2*gran_idx+:2] |
          ({2{s2_op == DOP_WRITE}} & s2_own_mask[2*gran_idx+:2]));
      overwritten[gran_idx] = &word_whole[2*gran_idx+:2];
    end
    counted = (s2_op == DOP_READ) ? touched : ~overwritten;
  end

  wire [8*GRAN-1:0] s2_syndrome = forward_s2 ? poison_syndrome(s3_poison_q) : s2_syndrome_q;

  assign ce_seen = forward_s2 ? {GRAN{1'b0}} : (s2_ce_q & counted);
  assign ue_seen = (forward_s2 ? s3_poison_q : s2_ue_q) & counted;

  // lowest uncorrectable granule, else lowest corrected granule
  always @(*) begin
    bk_res_err_granule = 2'd0;
    bk_res_syndrome    = 8'd0;
    for (scan = GRAN - 1; scan >= 0; scan = scan - 1) begin
      if (ce_seen[scan]) begin
        bk_res_err_granule = scan[1:0];
        bk_res_syndrome    = s2_syndrome[8*scan+:8];
      end
    end
    for (scan = GRAN - 1; scan >= 0; scan = scan - 1) begin
      if (ue_seen[scan]) begin
        bk_res_err_granule = scan[1:0];
        bk_res_syndrome    = s2_syndrome[8*scan+:8];
      end
    end
  end

  assign bk_res_valid  = s2_valid_q;
  assign bk_res_slot   = q_slot[s2_ptr_q];
  assign bk_res_chunk  = q_chunk[s2_ptr_q];
  assign bk_res_data   = old_data;
  assign bk_res_poison = old_bad & touched;
  assign bk_res_ce     = |ce_seen;
  assign bk_res_ue     = |ue_seen;

endmodule
