// ============================================================================
// shn_llc_data.v : data array and merge unit of a slice
// ============================================================================

module shn_llc_data #(
    parameter NUM_SETS    = 512,
    parameter NUM_WAYS    = 16,
    parameter LINE_BYTES  = 64,
    parameter NUM_CLIENTS = 32,
    parameter DP_TAG_W    = 8
) (
    input wire clk,
    input wire rst_n,

    // command
    input  wire                           dp_cmd_valid,
    input  wire [                    1:0] dp_cmd_op,
    input  wire [   $clog2(NUM_SETS)-1:0] dp_cmd_set,
    input  wire [   $clog2(NUM_WAYS)-1:0] dp_cmd_way,
    input  wire [       LINE_BYTES/4-1:0] dp_cmd_wmask,
    input  wire [         LINE_BYTES-1:0] dp_cmd_be,
    input  wire [       LINE_BYTES*8-1:0] dp_cmd_wdata,
    input  wire [       LINE_BYTES/4-1:0] dp_cmd_own_mask,
    input  wire [$clog2(NUM_CLIENTS)-1:0] dp_cmd_owner,
    input  wire                           dp_cmd_own_check,
    input  wire [                    2:0] dp_cmd_amo_op,
    input  wire                           dp_cmd_amo_size,
    input  wire [       LINE_BYTES/8-1:0] dp_cmd_wpoison,
    input  wire [           DP_TAG_W-1:0] dp_cmd_tag,
    output wire                           dp_room,

    // result
    output wire                            dp_res_valid,
    output wire [            DP_TAG_W-1:0] dp_res_tag,
    output wire [        LINE_BYTES*8-1:0] dp_res_data,
    output wire [        LINE_BYTES/8-1:0] dp_res_poison,
    output wire [      LINE_BYTES/4*5-1:0] dp_res_vote,
    output wire [        LINE_BYTES/4-1:0] dp_res_own_match,
    output wire                            dp_res_ce,
    output wire                            dp_res_ue,
    output wire [$clog2(LINE_BYTES/8)-1:0] dp_res_err_granule,
    output wire [                     7:0] dp_res_syndrome
);

  `include "shn_data.vh"
  `include "shn_state.vh"

  // ---------------------------------------------------------------------------
  // Derived sizes
  // ---------------------------------------------------------------------------
  localparam WORDS = LINE_BYTES / 4;
  localparam CHUNKS = LINE_BYTES / 32;
  localparam GRANULES = LINE_BYTES / 8;
  localparam LINE_W = LINE_BYTES * 8;
  localparam WAY_W = $clog2(NUM_WAYS);
  localparam CLIENT_W = $clog2(NUM_CLIENTS);
  localparam GRAN_IDX_W = $clog2(GRANULES);
  localparam CHUNK_IDX_W = (CHUNKS > 1) ? $clog2(CHUNKS) : 1;
  localparam BANK_ROWS = NUM_SETS * NUM_WAYS * LINE_BYTES / 128;
  localparam ROW_AW = $clog2(BANK_ROWS);
  localparam NUM_BANKS = DP_NUM_BANKS;
  localparam ROB_DEPTH = DP_ROB_DEPTH;
  localparam SLOT_W = $clog2(ROB_DEPTH);
  localparam ROB_COUNT_W = $clog2(ROB_DEPTH + 1);
  localparam CHUNK_VOTE_W = DP_CHUNK_WORDS * OWNID_W;
  localparam INDEX_W = SLOT_W + CHUNK_IDX_W;

  // ---------------------------------------------------------------------------
  // Bank map
  // ---------------------------------------------------------------------------
  // Rotation r = set[1:0] ^ way[1:0]. A 128-byte line keeps chunk c in bank
  // c ^ r. A 64-byte line uses the bank pair r[0], with chunk c in bank
  // {r[0], c ^ r[1]}, so the two ways sharing a row index land in different
  // pairs and hot words spread over all four banks.
  wire    [          1:0] rotate = dp_cmd_set[1:0] ^ dp_cmd_way[1:0];
  wire    [   ROW_AW-1:0] cmd_row;
  reg     [NUM_BANKS-1:0] bank_holds;
  reg     [          1:0] bank_chunk                                 [0:NUM_BANKS-1];
  reg     [   CHUNKS-1:0] chunk_touched;
  reg     [NUM_BANKS-1:0] bank_push;
  integer                 map_bank;
  integer                 map_chunk;

  generate
    if (LINE_BYTES == 128) begin : g_row128
      assign cmd_row = {dp_cmd_set, dp_cmd_way};
    end else begin : g_row64
      assign cmd_row = {dp_cmd_set, dp_cmd_way[WAY_W-1:1]};
    end
  endgenerate

  always @(*) begin
    for (map_chunk = 0; map_chunk < CHUNKS; map_chunk = map_chunk + 1) begin
      case (dp_cmd_op)
        DOP_READ: chunk_touched[map_chunk] = |dp_cmd_wmask[8*map_chunk+:8];
        DOP_WRITE:
        chunk_touched[map_chunk] = (|dp_cmd_wmask[8*map_chunk+:8]) | (|dp_cmd_own_mask[8*map_chunk+:8]) |
            (|dp_cmd_wpoison[4*map_chunk+:4]);
        DOP_AMO: chunk_touched[map_chunk] = |dp_cmd_wmask[8*map_chunk+:8];
        default: chunk_touched[map_chunk] = 1'b0;
      endcase
    end
    for (map_bank = 0; map_bank < NUM_BANKS; map_bank = map_bank + 1) begin
      if (LINE_BYTES == 128) begin
        bank_holds[map_bank] = 1'b1;
        bank_chunk[map_bank] = map_bank[1:0] ^ rotate;
      end else begin
        bank_holds[map_bank] = (map_bank[1] == rotate[0]);
        bank_chunk[map_bank] = {1'b0, map_bank[0] ^ rotate[1]};
      end
      bank_push[map_bank] = dp_cmd_valid & bank_holds[map_bank] &
          chunk_touched[bank_chunk[map_bank][CHUNK_IDX_W-1:0]];
    end
  end

  // ---------------------------------------------------------------------------
  // Banks
  // ---------------------------------------------------------------------------
  reg  [      SLOT_W-1:0] rob_head_q;
  reg  [      SLOT_W-1:0] rob_tail_q;
  reg  [ ROB_COUNT_W-1:0] rob_count_q;
  reg                     rob_room_q;

  wire [   NUM_BANKS-1:0] bank_room;
  wire [   NUM_BANKS-1:0] res_valid;
  wire [      SLOT_W-1:0] res_slot       [0:NUM_BANKS-1];
  wire [             1:0] res_chunk      [0:NUM_BANKS-1];
  wire [           255:0] res_data       [0:NUM_BANKS-1];
  wire [             3:0] res_poison     [0:NUM_BANKS-1];
  wire [CHUNK_VOTE_W-1:0] res_vote       [0:NUM_BANKS-1];
  wire [             7:0] res_own_match  [0:NUM_BANKS-1];
  wire [   NUM_BANKS-1:0] res_ce;
  wire [   NUM_BANKS-1:0] res_ue;
  wire [             1:0] res_err_granule[0:NUM_BANKS-1];
  wire [             7:0] res_syndrome   [0:NUM_BANKS-1];

  genvar bank_gen;
  generate
    for (bank_gen = 0; bank_gen < NUM_BANKS; bank_gen = bank_gen + 1) begin : g_bank
      wire [CHUNK_IDX_W-1:0] sel = bank_chunk[bank_gen][CHUNK_IDX_W-1:0];

      shn_llc_data_bank #(
          .ROWS       (BANK_ROWS),
          .CLIENT_W   (CLIENT_W),
          .SLOT_W     (SLOT_W),
          .QUEUE_DEPTH(DP_QUEUE_DEPTH)
      ) u_bank (
          .clk               (clk),
          .rst_n             (rst_n),
          .bk_push           (bank_push[bank_gen]),
          .bk_push_op        (dp_cmd_op),
          .bk_push_row       (cmd_row),
          .bk_push_chunk     (bank_chunk[bank_gen]),
          .bk_push_slot      (rob_tail_q),
          .bk_push_wmask     (dp_cmd_wmask[8*sel+:8]),
          .bk_push_be        (dp_cmd_be[32*sel+:32]),
          .bk_push_wdata     (dp_cmd_wdata[256*sel+:256]),
          .bk_push_own_mask  (dp_cmd_own_mask[8*sel+:8]),
          .bk_push_owner     (dp_cmd_owner),
          .bk_push_own_check (dp_cmd_own_check),
          .bk_push_amo_op    (dp_cmd_amo_op),
          .bk_push_amo_size  (dp_cmd_amo_size),
          .bk_push_wpoison   (dp_cmd_wpoison[4*sel+:4]),
          .bk_room           (bank_room[bank_gen]),
          .bk_res_valid      (res_valid[bank_gen]),
          .bk_res_slot       (res_slot[bank_gen]),
          .bk_res_chunk      (res_chunk[bank_gen]),
          .bk_res_data       (res_data[bank_gen]),
          .bk_res_poison     (res_poison[bank_gen]),
          .bk_res_vote       (res_vote[bank_gen]),
          .bk_res_own_match  (res_own_match[bank_gen]),
          .bk_res_ce         (res_ce[bank_gen]),
          .bk_res_ue         (res_ue[bank_gen]),
          .bk_res_err_granule(res_err_granule[bank_gen]),
          .bk_res_syndrome   (res_syndrome[bank_gen])
      );
    end
  endgenerate

  assign dp_room = rob_room_q & (&bank_room);

  // ---------------------------------------------------------------------------
  // Result buffer
  // ---------------------------------------------------------------------------
  // One entry per command in command order. Each bank writes its chunks into a
  // RAM of its own, indexed by slot, when the operation leaves S2. The head
  // retires once every chunk it named has arrived.
  localparam INFO_W = 4 + CHUNK_VOTE_W + 8 + 1 + 1 + 2 + 8;
  localparam STORE_W = 256 + INFO_W;

  reg     [          CHUNKS-1:0] rob_pending_q  [0:ROB_DEPTH-1];
  reg     [          CHUNKS-1:0] rob_need_q     [0:ROB_DEPTH-1];
  reg     [                 1:0] rob_rotate_q   [0:ROB_DEPTH-1];
  reg     [        DP_TAG_W-1:0] rob_tag_q      [0:ROB_DEPTH-1];

  reg     [ROB_DEPTH*CHUNKS-1:0] arrive;
  reg     [         INDEX_W-1:0] res_index      [0:NUM_BANKS-1];
  wire    [               255:0] bank_head_data [0:NUM_BANKS-1];
  wire    [          INFO_W-1:0] bank_head_info [0:NUM_BANKS-1];
  wire    [          SLOT_W-1:0] rob_head_next;
  reg     [          SLOT_W-1:0] rob_ahead_q;
  reg                            rob_moved_q;
  wire                           rob_nonempty;
  wire    [     ROB_COUNT_W-1:0] rob_count_next;
  integer                        arrive_bank;

  always @(*) begin
    arrive = {ROB_DEPTH * CHUNKS{1'b0}};
    for (arrive_bank = 0; arrive_bank < NUM_BANKS; arrive_bank = arrive_bank + 1) begin
      res_index[arrive_bank] = {res_slot[arrive_bank], res_chunk[arrive_bank][CHUNK_IDX_W-1:0]};
      if (res_valid[arrive_bank]) begin
        arrive[res_index[arrive_bank]] = 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (dp_cmd_valid) begin
      rob_tag_q[rob_tail_q]    <= dp_cmd_tag;
      rob_need_q[rob_tail_q]   <= chunk_touched;
      rob_rotate_q[rob_tail_q] <= rotate;
    end
  end

  // Every cycle the RAM reads the slot after the head, from a register, so
  // that a slot has its data when it becomes head. The address must not come
  // from retire, because the macro address pins load that net past the cycle.
  // A chunk written in the cycle of that read is missed by it and is kept one
  // cycle in a late register. A chunk written while its slot is head is taken
  // from the bank, and the hold register keeps the head chunk from then on.
  generate
    for (bank_gen = 0; bank_gen < NUM_BANKS; bank_gen = bank_gen + 1) begin : g_store
      wire [STORE_W-1:0] store_rdata;
      reg late_valid_q;
      reg [SLOT_W-1:0] late_slot_q;
      reg [STORE_W-1:0] late_entry_q;
      reg [STORE_W-1:0] hold_entry_q;
      wire [INFO_W-1:0] res_info = {
        res_poison[bank_gen],
        res_vote[bank_gen],
        res_own_match[bank_gen],
        res_ce[bank_gen],
        res_ue[bank_gen],
        res_err_granule[bank_gen],
        res_syndrome[bank_gen]
      };
      wire [STORE_W-1:0] res_entry = {res_info, res_data[bank_gen]};
      wire head_live = res_valid[bank_gen] & (res_slot[bank_gen] == rob_head_q);
      wire head_late = late_valid_q & (late_slot_q == rob_head_q);
      wire [ STORE_W-1:0] head_entry = head_live ? res_entry : head_late ? late_entry_q :
          rob_moved_q ? store_rdata : hold_entry_q;

      shn_ram_1r1w #(
          .DEPTH  (ROB_DEPTH),
          .WIDTH  (STORE_W),
          .WMASK_W(1)
      ) u_store (
          .clk  (clk),
          .re   (rob_nonempty),
          .raddr(rob_ahead_q),
          .rdata(store_rdata),
          .we   (res_valid[bank_gen]),
          .waddr(res_slot[bank_gen]),
          .wdata(res_entry),
          .wmask(1'b1)
      );

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          late_valid_q <= 1'b0;
        end else begin
          late_valid_q <= res_valid[bank_gen];
        end
      end

      always @(posedge clk) begin
        if (res_valid[bank_gen]) begin
          late_slot_q  <= res_slot[bank_gen];
          late_entry_q <= res_entry;
        end
      end

      always @(posedge clk) begin
        hold_entry_q <= head_entry;
      end

      assign bank_head_data[bank_gen] = head_entry[255:0];
      assign bank_head_info[bank_gen] = head_entry[STORE_W-1:256];
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Head entry
  // ---------------------------------------------------------------------------
  // A chunk the head command did not touch reports no poison, match or error.
  reg     [       LINE_W-1:0] head_data;
  reg     [     GRANULES-1:0] head_poison;
  reg     [WORDS*OWNID_W-1:0] head_vote;
  reg     [        WORDS-1:0] head_match;
  reg     [       CHUNKS-1:0] head_ce;
  reg     [       CHUNKS-1:0] head_ue;
  reg     [     2*CHUNKS-1:0] head_errg;
  reg     [     8*CHUNKS-1:0] head_syn;
  reg     [       CHUNKS-1:0] head_arrive;
  reg     [   GRAN_IDX_W-1:0] head_err_granule;
  reg     [              7:0] head_err_syndrome;
  reg     [              1:0] head_bank;
  reg     [       INFO_W-1:0] head_info;
  reg                         head_need;
  wire    [              1:0] head_rotate = rob_rotate_q[rob_head_q];
  wire                        retire;
  integer                     head_chunk;
  integer                     error_chunk;

  always @(*) begin
    for (head_chunk = 0; head_chunk < CHUNKS; head_chunk = head_chunk + 1) begin
      if (LINE_BYTES == 128) begin
        head_bank = head_chunk[1:0] ^ head_rotate;
      end else begin
        head_bank = {head_rotate[0], head_chunk[0] ^ head_rotate[1]};
      end
      head_need = rob_need_q[rob_head_q][head_chunk];
      head_info = bank_head_info[head_bank];
      head_arrive[head_chunk] = arrive[{rob_head_q, head_chunk[CHUNK_IDX_W-1:0]}];
      head_data[256*head_chunk+:256] = bank_head_data[head_bank];
      {head_poison[4*head_chunk+:4], head_vote[CHUNK_VOTE_W*head_chunk+:CHUNK_VOTE_W],
       head_match[8*head_chunk+:8], head_ce[head_chunk], head_ue[head_chunk],
       head_errg[2*head_chunk+:2], head_syn[8*head_chunk+:8]} = head_info;
      if (!head_need) begin
        head_poison[4*head_chunk+:4] = 4'd0;
        head_match[8*head_chunk+:8]  = 8'd0;
        head_ce[head_chunk]          = 1'b0;
        head_ue[head_chunk]          = 1'b0;
      end
    end
  end

  // first uncorrectable chunk, else first corrected chunk
  always @(*) begin
    head_err_granule  = {GRAN_IDX_W{1'b0}};
    head_err_syndrome = 8'd0;
    for (error_chunk = CHUNKS - 1; error_chunk >= 0; error_chunk = error_chunk - 1) begin
      if (head_ce[error_chunk]) begin
        head_err_granule  = {error_chunk[CHUNK_IDX_W-1:0], head_errg[2*error_chunk+:2]};
        head_err_syndrome = head_syn[8*error_chunk+:8];
      end
    end
    for (error_chunk = CHUNKS - 1; error_chunk >= 0; error_chunk = error_chunk - 1) begin
      if (head_ue[error_chunk]) begin
        head_err_granule  = {error_chunk[CHUNK_IDX_W-1:0], head_errg[2*error_chunk+:2]};
        head_err_syndrome = head_syn[8*error_chunk+:8];
      end
    end
  end

  assign retire = rob_nonempty & ((rob_pending_q[rob_head_q] & ~head_arrive) == {CHUNKS{1'b0}});

  // ---------------------------------------------------------------------------
  // Result buffer control
  // ---------------------------------------------------------------------------
  integer entry;

  assign rob_count_next = rob_count_q + {{(ROB_COUNT_W - 1) {1'b0}}, dp_cmd_valid} -
      {{(ROB_COUNT_W - 1) {1'b0}}, retire};
  assign rob_head_next = retire ? rob_head_q + 1'b1 : rob_head_q;
  assign rob_nonempty = (rob_count_q != {ROB_COUNT_W{1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rob_head_q  <= {SLOT_W{1'b0}};
      rob_ahead_q <= {{(SLOT_W - 1) {1'b0}}, 1'b1};
      rob_moved_q <= 1'b0;
      rob_tail_q  <= {SLOT_W{1'b0}};
      rob_count_q <= {ROB_COUNT_W{1'b0}};
      rob_room_q  <= 1'b0;
      for (entry = 0; entry < ROB_DEPTH; entry = entry + 1) begin
        rob_pending_q[entry] <= {CHUNKS{1'b0}};
      end
    end else begin
      if (dp_cmd_valid) rob_tail_q <= rob_tail_q + 1'b1;
      rob_head_q  <= rob_head_next;
      rob_ahead_q <= rob_head_next + 1'b1;
      rob_moved_q <= retire;
      rob_count_q <= rob_count_next;
      rob_room_q  <= (rob_count_next <= ROB_DEPTH - DP_ROOM_OPS);
      for (entry = 0; entry < ROB_DEPTH; entry = entry + 1) begin
        if (dp_cmd_valid && rob_tail_q == entry[SLOT_W-1:0]) begin
          rob_pending_q[entry] <= chunk_touched;
        end else begin
          rob_pending_q[entry] <= rob_pending_q[entry] & ~arrive[entry*CHUNKS+:CHUNKS];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Result register
  // ---------------------------------------------------------------------------
  reg                     res_valid_q;
  reg [     DP_TAG_W-1:0] res_tag_q;
  reg [       LINE_W-1:0] res_data_q;
  reg [     GRANULES-1:0] res_poison_q;
  reg [WORDS*OWNID_W-1:0] res_vote_q;
  reg [        WORDS-1:0] res_match_q;
  reg                     res_ce_q;
  reg                     res_ue_q;
  reg [   GRAN_IDX_W-1:0] res_err_granule_q;
  reg [              7:0] res_syndrome_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      res_valid_q <= 1'b0;
    end else begin
      res_valid_q <= retire;
    end
  end

  always @(posedge clk) begin
    if (retire) begin
      res_tag_q         <= rob_tag_q[rob_head_q];
      res_data_q        <= head_data;
      res_poison_q      <= head_poison;
      res_vote_q        <= head_vote;
      res_match_q       <= head_match;
      res_ce_q          <= |head_ce;
      res_ue_q          <= |head_ue;
      res_err_granule_q <= head_err_granule;
      res_syndrome_q    <= head_err_syndrome;
    end
  end

  assign dp_res_valid       = res_valid_q;
  assign dp_res_tag         = res_tag_q;
  assign dp_res_data        = res_data_q;
  assign dp_res_poison      = res_poison_q;
  assign dp_res_vote        = res_vote_q;
  assign dp_res_own_match   = res_match_q;
  assign dp_res_ce          = res_ce_q;
  assign dp_res_ue          = res_ue_q;
  assign dp_res_err_granule = res_err_granule_q;
  assign dp_res_syndrome    = res_syndrome_q;

endmodule
