// ============================================================================
// shn_llc_shr.v : sharer directory RAM and Inv fan-out
// ============================================================================

module shn_llc_shr #(
    parameter NUM_SETS     = 512,
    parameter NUM_WAYS     = 16,
    parameter LINE_BYTES   = 64,
    parameter NUM_CLIENTS  = 32,
    parameter NUM_TRACKERS = 48,
    parameter PADDR_WIDTH  = 48,
    parameter SHARERS_EN   = 1
) (
    clk,
    rst_n,
    slice_id,
    sd_rd_en,
    sd_rd_set,
    sd_rd_row,
    sd_wr_en,
    sd_wr_set,
    sd_wr_row,
    sd_job_valid,
    sd_job_trk,
    sd_job_laddr,
    sd_job_vec,
    sd_room,
    sd_fwd_valid,
    sd_fwd_ready,
    sd_fwd_flit,
    sd_sent_valid,
    sd_sent_trk,
    sd_done_valid,
    sd_done_trk,
    ev_inv
);

  `include "shn_msg.vh"
  `include "shn_cfg.vh"
  `include "shn_core.vh"

  localparam SHR_ROW_W = NUM_WAYS * NUM_CLIENTS;
  localparam JOB_W = TRK_W + LADDR_W + NUM_CLIENTS;

  // ---------------------------------------------------------------------------
  // Ports
  // ---------------------------------------------------------------------------
  input wire clk;
  input wire rst_n;
  input wire [MSG_SLICE_W-1:0] slice_id;
  input wire sd_rd_en;
  input wire [SET_W-1:0] sd_rd_set;
  output wire [SHR_ROW_W-1:0] sd_rd_row;
  input wire sd_wr_en;
  input wire [SET_W-1:0] sd_wr_set;
  input wire [SHR_ROW_W-1:0] sd_wr_row;
  input wire sd_job_valid;
  input wire [TRK_W-1:0] sd_job_trk;
  input wire [LADDR_W-1:0] sd_job_laddr;
  input wire [NUM_CLIENTS-1:0] sd_job_vec;
  output wire sd_room;
  output wire sd_fwd_valid;
  input wire sd_fwd_ready;
  output wire [FWD_W-1:0] sd_fwd_flit;
  output wire sd_sent_valid;
  output wire [TRK_W-1:0] sd_sent_trk;
  output wire sd_done_valid;
  output wire [TRK_W-1:0] sd_done_trk;
  output wire ev_inv;

  generate
    if (SHARERS_EN != 0) begin : g_shr

      // -----------------------------------------------------------------------
      // Sharer RAM
      // -----------------------------------------------------------------------
      // The read is presented in the issue cycle and the write in T3. The
      // read is registered here and the write inside the RAM wrapper, so that
      // every macro pin starts at a flop of this unit.
      reg             rd_en_q;
      reg [SET_W-1:0] rd_set_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          rd_en_q  <= 1'b0;
          rd_set_q <= {SET_W{1'b0}};
        end else begin
          rd_en_q <= sd_rd_en;
          if (sd_rd_en) begin
            rd_set_q <= sd_rd_set;
          end
        end
      end

      shn_ram_1r1w_lw #(
          .DEPTH  (NUM_SETS),
          .WIDTH  (SHR_ROW_W),
          .WMASK_W(1)
      ) u_shr_ram (
          .clk  (clk),
          .rst_n(rst_n),
          .re   (rd_en_q),
          .raddr(rd_set_q),
          .rdata(sd_rd_row),
          .we   (sd_wr_en),
          .waddr(sd_wr_set),
          .wdata(sd_wr_row),
          .wmask(1'b1)
      );

      // -----------------------------------------------------------------------
      // Inv fan-out, one Inv per cycle
      // -----------------------------------------------------------------------
      wire [             JOB_W-1:0] head;
      wire                          empty;
      wire                          full;
      wire [$clog2(SD_DEPTH+1)-1:0] count;
      reg  [       NUM_CLIENTS-1:0] sent_q;
      wire                          pop;

      shn_fifo #(
          .DEPTH(SD_DEPTH),
          .WIDTH(JOB_W)
      ) u_jobs (
          .clk      (clk),
          .rst_n    (rst_n),
          .push     (sd_job_valid),
          .push_data({sd_job_vec, sd_job_laddr, sd_job_trk}),
          .pop      (pop),
          .pop_data (head),
          .full     (full),
          .empty    (empty),
          .count    (count)
      );

      wire [TRK_W-1:0] head_trk = head[TRK_W-1:0];
      wire [LADDR_W-1:0] head_laddr = head[TRK_W+:LADDR_W];
      wire [NUM_CLIENTS-1:0] head_vec = head[TRK_W+LADDR_W+:NUM_CLIENTS];
      wire [NUM_CLIENTS-1:0] remain = head_vec & ~sent_q;
      wire [NUM_CLIENTS-1:0] pick = remain & (~remain + 1'b1);
      wire [NUM_CLIENTS-1:0] left_after = remain & ~pick;

      reg [CLIENT_W-1:0] dst;
      integer k;
      always @(*) begin
        dst = {CLIENT_W{1'b0}};
        for (k = 0; k < NUM_CLIENTS; k = k + 1) begin
          if (pick[k]) begin
            dst = dst | k[CLIENT_W-1:0];
          end
        end
      end

      wire send = !empty && (remain != {NUM_CLIENTS{1'b0}}) && sd_fwd_ready;
      assign pop = !empty && ((remain == {NUM_CLIENTS{1'b0}}) ||
                              (send && (left_after == {NUM_CLIENTS{1'b0}})));

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          sent_q <= {NUM_CLIENTS{1'b0}};
        end else if (pop) begin
          sent_q <= {NUM_CLIENTS{1'b0}};
        end else if (send) begin
          sent_q <= sent_q | pick;
        end
      end

      wire [MSG_LADDR_W-1:0] flit_laddr = {{(MSG_LADDR_W - LADDR_W) {1'b0}}, head_laddr};
      wire [MSG_WMASK_W-1:0] flit_wmask = {{(MSG_WMASK_W - WORDS) {1'b0}}, {WORDS{1'b1}}};
      wire [MSG_SLICE_W-1:0] flit_slice = slice_id;
      wire [MSG_TRK_W-1:0] flit_trk = {{(MSG_TRK_W - TRK_W) {1'b0}}, head_trk};
      wire [MSG_CLIENT_W-1:0] flit_dst = {{(MSG_CLIENT_W - CLIENT_W) {1'b0}}, dst};

      assign sd_fwd_valid  = !empty && (remain != {NUM_CLIENTS{1'b0}});
      assign sd_fwd_flit   = {flit_trk, flit_wmask, flit_laddr, flit_slice, flit_dst, FWD_INV};
      assign sd_sent_valid = send;
      assign sd_sent_trk   = head_trk;
      assign sd_done_valid = pop;
      assign sd_done_trk   = head_trk;
      assign sd_room       = !full;
      assign ev_inv        = send;

      wire unused_count = ^count;

    end else begin : g_no_shr
      assign sd_rd_row     = {SHR_ROW_W{1'b0}};
      assign sd_room       = 1'b1;
      assign sd_fwd_valid  = 1'b0;
      assign sd_fwd_flit   = {FWD_W{1'b0}};
      assign sd_sent_valid = 1'b0;
      assign sd_sent_trk   = {TRK_W{1'b0}};
      assign sd_done_valid = 1'b0;
      assign sd_done_trk   = {TRK_W{1'b0}};
      assign ev_inv        = 1'b0;
      wire unused_inputs = ^{sd_rd_en, sd_rd_set, sd_wr_en, sd_wr_set, sd_wr_row, sd_job_valid,
                             sd_job_trk, sd_job_laddr, sd_job_vec, sd_fwd_ready, clk, rst_n, slice_id};
    end
  endgenerate

endmodule
