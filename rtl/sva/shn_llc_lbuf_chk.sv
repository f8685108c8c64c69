// ============================================================================
// shn_llc_lbuf_chk.sv : line buffer reads against a shadow array
// ============================================================================

module shn_llc_lbuf_chk #(
    parameter int NUM_TRACKERS = 48,
    parameter int LINE_BYTES   = 64
) (
    input logic                            clk,
    input logic                            rst_n,
    input logic                            lb_dpw_valid,
    input logic [$clog2(NUM_TRACKERS)-1:0] lb_dpw_trk,
    input logic [          LINE_BYTES-1:0] lb_dpw_be,
    input logic [        LINE_BYTES*8-1:0] lb_dpw_data,
    input logic                            lb_bw_gnt,
    input logic [$clog2(NUM_TRACKERS)-1:0] lb_bw_trk,
    input logic [  $clog2(LINE_BYTES)-6:0] lb_bw_chunk,
    input logic [                    31:0] lb_bw_be,
    input logic [                   255:0] lb_bw_data,
    input logic                            lb_nw_gnt,
    input logic [$clog2(NUM_TRACKERS)-1:0] lb_nw_trk,
    input logic [  $clog2(LINE_BYTES)-6:0] lb_nw_chunk,
    input logic [                    31:0] lb_nw_be,
    input logic                            lb_nw_amo,
    input logic [                   255:0] lb_nw_data,
    input logic [                     3:0] lb_nw_poison,
    input logic                            lb_ra_valid,
    input logic [$clog2(NUM_TRACKERS)-1:0] lb_ra_trk,
    input logic                            lb_rb_gnt,
    input logic [$clog2(NUM_TRACKERS)-1:0] lb_rb_trk,
    input logic [        LINE_BYTES*8-1:0] lb_rdata,
    input logic [                   255:0] lb_amo_rdata,
    input logic [                     3:0] lb_amo_rpois
);

  localparam int TRK_W = $clog2(NUM_TRACKERS);
  localparam int LINE_W = LINE_BYTES * 8;

  default disable iff (!rst_n);

  // ---------------------------------------------------------------------------
  // Shadow lines
  // ---------------------------------------------------------------------------
  // The shadow takes each granted write in the cycle it is presented, byte by
  // byte. A port A read is made in the cycle after it is presented and a
  // port B read in the cycle of its grant. Either returns its line one cycle
  // later, and every byte written before the read was made must be in it.
  logic [LINE_W-1:0] line_shadow[NUM_TRACKERS];
  logic [LINE_BYTES-1:0] line_known[NUM_TRACKERS];
  logic [259:0] amo_shadow[NUM_TRACKERS];
  logic amo_known[NUM_TRACKERS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int t = 0; t < NUM_TRACKERS; t++) begin
        line_known[t] <= '0;
        amo_known[t]  <= 1'b0;
      end
    end else begin
      for (int b = 0; b < LINE_BYTES; b++) begin
        if (lb_dpw_valid && lb_dpw_be[b]) begin
          line_shadow[lb_dpw_trk][b*8+:8] <= lb_dpw_data[b*8+:8];
          line_known[lb_dpw_trk][b]       <= 1'b1;
        end
      end
      for (int b = 0; b < 32; b++) begin
        if (lb_bw_gnt && lb_bw_be[b]) begin
          line_shadow[lb_bw_trk][lb_bw_chunk*256+b*8+:8] <= lb_bw_data[b*8+:8];
          line_known[lb_bw_trk][lb_bw_chunk*32+b]        <= 1'b1;
        end
        if (lb_nw_gnt && !lb_nw_amo && lb_nw_be[b]) begin
          line_shadow[lb_nw_trk][lb_nw_chunk*256+b*8+:8] <= lb_nw_data[b*8+:8];
          line_known[lb_nw_trk][lb_nw_chunk*32+b]        <= 1'b1;
        end
      end
      if (lb_nw_gnt && lb_nw_amo) begin
        amo_shadow[lb_nw_trk] <= {lb_nw_poison, lb_nw_data};
        amo_known[lb_nw_trk]  <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Reads
  // ---------------------------------------------------------------------------
  logic ra_q;
  logic [TRK_W-1:0] ra_trk_q;
  logic check_q;
  logic [LINE_W-1:0] expect_q;
  logic [LINE_BYTES-1:0] known_q;
  logic amo_check_q;
  logic [259:0] amo_expect_q;

  wire read_now = ra_q || lb_rb_gnt;
  wire [TRK_W-1:0] read_trk = ra_q ? ra_trk_q : lb_rb_trk;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ra_q        <= 1'b0;
      check_q     <= 1'b0;
      amo_check_q <= 1'b0;
    end else begin
      ra_q        <= lb_ra_valid;
      ra_trk_q    <= lb_ra_trk;
      check_q     <= read_now;
      amo_check_q <= read_now && amo_known[read_trk];
      if (read_now) begin
        expect_q     <= line_shadow[read_trk];
        known_q      <= line_known[read_trk];
        amo_expect_q <= amo_shadow[read_trk];
      end
    end
  end

  logic [LINE_W-1:0] care;
  always_comb begin
    for (int b = 0; b < LINE_BYTES; b++) care[b*8+:8] = {8{known_q[b]}};
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  a_one_read :
  assert property (@(posedge clk) !(ra_q && lb_rb_gnt))
  else $error("line buffer granted port B in a port A read cycle");

  a_read_line :
  assert property (@(posedge clk) check_q |-> ((lb_rdata ^ expect_q) & care) == '0)
  else $error("line buffer read differs from the bytes last written");

  a_read_amo :
  assert property (@(posedge clk) amo_check_q |-> {lb_amo_rpois, lb_amo_rdata} == amo_expect_q)
  else $error("atomic operand read differs from the last write");

endmodule

bind shn_llc_lbuf shn_llc_lbuf_chk #(
    .NUM_TRACKERS(NUM_TRACKERS),
    .LINE_BYTES  (LINE_BYTES)
) u_lbuf_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .lb_dpw_valid(lb_dpw_valid),
    .lb_dpw_trk  (lb_dpw_trk),
    .lb_dpw_be   (lb_dpw_be),
    .lb_dpw_data (lb_dpw_data),
    .lb_bw_gnt   (lb_bw_gnt),
    .lb_bw_trk   (lb_bw_trk),
    .lb_bw_chunk (lb_bw_chunk),
    .lb_bw_be    (lb_bw_be),
    .lb_bw_data  (lb_bw_data),
    .lb_nw_gnt   (lb_nw_gnt),
    .lb_nw_trk   (lb_nw_trk),
    .lb_nw_chunk (lb_nw_chunk),
    .lb_nw_be    (lb_nw_be),
    .lb_nw_amo   (lb_nw_amo),
    .lb_nw_data  (lb_nw_data),
    .lb_nw_poison(lb_nw_poison),
    .lb_ra_valid (lb_ra_valid),
    .lb_ra_trk   (lb_ra_trk),
    .lb_rb_gnt   (lb_rb_gnt),
    .lb_rb_trk   (lb_rb_trk),
    .lb_rdata    (lb_rdata),
    .lb_amo_rdata(lb_amo_rdata),
    .lb_amo_rpois(lb_amo_rpois)
);
