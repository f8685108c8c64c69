// ============================================================================
// tb_lbuf.sv : line buffer reads against a reference model
// ============================================================================

module tb_lbuf #(
    parameter int NUM_TRACKERS = 48,
    parameter int LINE_BYTES   = 64,
    parameter int CYCLES       = 20000
);

  localparam int TRK_W = $clog2(NUM_TRACKERS);
  localparam int CHUNKS = LINE_BYTES / 32;
  localparam int CHUNK_IDX_W = (CHUNKS > 1) ? $clog2(CHUNKS) : 1;
  localparam int LINE_W = LINE_BYTES * 8;
  // a few trackers only, so reads often meet a write of their own tracker
  localparam int HOT = 4;

  // ---------------------------------------------------------------------------
  // Clock, reset and the device under test
  // ---------------------------------------------------------------------------
  logic clk = 1'b0;
  // rst_n falls at time 0, so every asynchronous reset sees an edge
  logic rst_n = 1'b1;
  initial rst_n = 1'b0;

  always #5 clk = ~clk;

  logic                   lb_dpw_valid = 1'b0;
  logic [      TRK_W-1:0] lb_dpw_trk = '0;
  logic [ LINE_BYTES-1:0] lb_dpw_be = '0;
  logic [     LINE_W-1:0] lb_dpw_data = '0;
  logic                   lb_bw_valid = 1'b0;
  wire                    lb_bw_gnt;
  logic [      TRK_W-1:0] lb_bw_trk = '0;
  logic [CHUNK_IDX_W-1:0] lb_bw_chunk = '0;
  logic [           31:0] lb_bw_be = '0;
  logic [          255:0] lb_bw_data = '0;
  logic                   lb_nw_valid = 1'b0;
  wire                    lb_nw_gnt;
  logic [      TRK_W-1:0] lb_nw_trk = '0;
  logic [CHUNK_IDX_W-1:0] lb_nw_chunk = '0;
  logic [           31:0] lb_nw_be = '0;
  logic                   lb_nw_amo = 1'b0;
  logic [          255:0] lb_nw_data = '0;
  logic [            3:0] lb_nw_poison = '0;
  logic                   lb_ra_valid = 1'b0;
  logic [      TRK_W-1:0] lb_ra_trk = '0;
  logic                   lb_rb_valid = 1'b0;
  wire                    lb_rb_gnt;
  logic [      TRK_W-1:0] lb_rb_trk = '0;
  wire  [     LINE_W-1:0] lb_rdata;
  wire  [          255:0] lb_amo_rdata;
  wire  [            3:0] lb_amo_rpois;

  shn_llc_lbuf #(
      .NUM_TRACKERS(NUM_TRACKERS),
      .LINE_BYTES  (LINE_BYTES)
  ) dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .lb_dpw_valid(lb_dpw_valid),
      .lb_dpw_trk  (lb_dpw_trk),
      .lb_dpw_be   (lb_dpw_be),
      .lb_dpw_data (lb_dpw_data),
      .lb_bw_valid (lb_bw_valid),
      .lb_bw_gnt   (lb_bw_gnt),
      .lb_bw_trk   (lb_bw_trk),
      .lb_bw_chunk (lb_bw_chunk),
      .lb_bw_be    (lb_bw_be),
      .lb_bw_data  (lb_bw_data),
      .lb_nw_valid (lb_nw_valid),
      .lb_nw_gnt   (lb_nw_gnt),
      .lb_nw_trk   (lb_nw_trk),
      .lb_nw_chunk (lb_nw_chunk),
      .lb_nw_be    (lb_nw_be),
      .lb_nw_amo   (lb_nw_amo),
      .lb_nw_data  (lb_nw_data),
      .lb_nw_poison(lb_nw_poison),
      .lb_ra_valid (lb_ra_valid),
      .lb_ra_trk   (lb_ra_trk),
      .lb_rb_valid (lb_rb_valid),
      .lb_rb_gnt   (lb_rb_gnt),
      .lb_rb_trk   (lb_rb_trk),
      .lb_rdata    (lb_rdata),
      .lb_amo_rdata(lb_amo_rdata),
      .lb_amo_rpois(lb_amo_rpois)
  );

  // ---------------------------------------------------------------------------
  // Reference model
  // ---------------------------------------------------------------------------
  // Bytes and operands as written through the granted ports, each write
  // visible from the cycle after it is presented.
  logic [7:0] model_byte[NUM_TRACKERS][LINE_BYTES];
  bit model_known[NUM_TRACKERS][LINE_BYTES];
  logic [259:0] model_amo[NUM_TRACKERS];
  bit model_amo_known[NUM_TRACKERS];
  bit written_now[NUM_TRACKERS];

  int errors = 0;
  int reads = 0;
  int late_reads = 0;
  int late_amo_reads = 0;
  int rb_grants = 0;

  function automatic logic [TRK_W-1:0] pick_trk();
    return TRK_W'(($urandom % 4 != 0) ? $urandom % HOT : $urandom % NUM_TRACKERS);
  endfunction

  // ---------------------------------------------------------------------------
  // Stimulus and checks
  // ---------------------------------------------------------------------------
  task automatic drive();
    lb_dpw_valid = ($urandom % 5 == 0);
    lb_dpw_trk   = pick_trk();
    for (int b = 0; b < LINE_BYTES; b++) lb_dpw_be[b] = ($urandom % 3 == 0);
    for (int w = 0; w < LINE_W / 32; w++) lb_dpw_data[w*32+:32] = $urandom;
    lb_bw_valid = ($urandom % 3 == 0);
    lb_bw_trk   = pick_trk();
    lb_bw_chunk = CHUNK_IDX_W'($urandom % CHUNKS);
    lb_bw_be    = ($urandom % 2 == 0) ? '1 : $urandom;
    for (int w = 0; w < 8; w++) lb_bw_data[w*32+:32] = $urandom;
    lb_nw_valid  = ($urandom % 3 == 0);
    lb_nw_trk    = pick_trk();
    lb_nw_chunk  = CHUNK_IDX_W'($urandom % CHUNKS);
    lb_nw_be     = $urandom;
    lb_nw_amo    = ($urandom % 4 == 0);
    lb_nw_poison = 4'($urandom);
    for (int w = 0; w < 8; w++) lb_nw_data[w*32+:32] = $urandom;
    lb_ra_valid = ($urandom % 3 == 0);
    lb_ra_trk   = pick_trk();
    // port B keeps its request until granted, and sometimes changes it
    if (!lb_rb_valid || $urandom % 8 == 0) begin
      lb_rb_valid = ($urandom % 2 == 0);
      lb_rb_trk   = pick_trk();
    end
  endtask

  logic ra_q;
  logic [TRK_W-1:0] ra_trk_q;
  logic check_q;
  logic [LINE_W-1:0] expect_line;
  logic [LINE_BYTES-1:0] expect_known;
  logic amo_check_q;
  logic [259:0] expect_amo;
  logic rb_gnt;
  logic bw_gnt;
  logic nw_gnt;

  initial begin
    ra_q = 1'b0;
    check_q = 1'b0;
    amo_check_q = 1'b0;
    for (int t = 0; t < NUM_TRACKERS; t++) begin
      model_amo_known[t] = 1'b0;
      written_now[t] = 1'b0;
      for (int b = 0; b < LINE_BYTES; b++) model_known[t][b] = 1'b0;
    end
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    repeat (CYCLES) begin
      @(negedge clk);
      drive();
      #1;
      rb_gnt = lb_rb_gnt;
      bw_gnt = lb_bw_gnt;
      nw_gnt = lb_nw_gnt;

      // data of the read made in the cycle before
      if (check_q) begin
        reads++;
        for (int b = 0; b < LINE_BYTES; b++) begin
          if (expect_known[b] && lb_rdata[b*8+:8] !== expect_line[b*8+:8]) begin
            errors++;
            if (errors < 10)
              $display(
                  "ERROR %0t: byte %0d read %02h, expected %02h",
                  $time,
                  b,
                  lb_rdata[b*8+:8],
                  expect_line[b*8+:8]
              );
          end
        end
      end
      if (amo_check_q && {lb_amo_rpois, lb_amo_rdata} !== expect_amo) begin
        errors++;
        if (errors < 10) $display("ERROR %0t: atomic operand differs", $time);
      end
      if (rb_gnt && !lb_rb_valid) begin
        errors++;
        $display("ERROR %0t: port B granted without a request", $time);
      end

      // the read made in this cycle sees every write presented before it
      check_q = 1'b0;
      amo_check_q = 1'b0;
      if (ra_q || rb_gnt) begin
        automatic logic [TRK_W-1:0] read_trk = ra_q ? ra_trk_q : lb_rb_trk;
        automatic int t = int'(read_trk);
        if (ra_q && rb_gnt) begin
          errors++;
          $display("ERROR %0t: port B granted in a port A read cycle", $time);
        end
        if (rb_gnt) rb_grants++;
        if (written_now[t]) late_reads++;
        if (written_now[t] && model_amo_known[t]) late_amo_reads++;
        for (int b = 0; b < LINE_BYTES; b++) begin
          expect_line[b*8+:8] = model_byte[t][b];
          expect_known[b] = model_known[t][b];
        end
        expect_amo = model_amo[t];
        check_q = 1'b1;
        amo_check_q = model_amo_known[t];
      end
      ra_q = lb_ra_valid;
      ra_trk_q = lb_ra_trk;

      // writes presented in this cycle
      for (int t = 0; t < NUM_TRACKERS; t++) written_now[t] = 1'b0;
      for (int b = 0; b < LINE_BYTES; b++) begin
        if (lb_dpw_valid && lb_dpw_be[b]) begin
          model_byte[lb_dpw_trk][b] = lb_dpw_data[b*8+:8];
          model_known[lb_dpw_trk][b] = 1'b1;
          written_now[lb_dpw_trk] = 1'b1;
        end
      end
      for (int b = 0; b < 32; b++) begin
        if (bw_gnt && lb_bw_be[b]) begin
          model_byte[lb_bw_trk][lb_bw_chunk*32+b] = lb_bw_data[b*8+:8];
          model_known[lb_bw_trk][lb_bw_chunk*32+b] = 1'b1;
          written_now[lb_bw_trk] = 1'b1;
        end
        if (nw_gnt && !lb_nw_amo && lb_nw_be[b]) begin
          model_byte[lb_nw_trk][lb_nw_chunk*32+b] = lb_nw_data[b*8+:8];
          model_known[lb_nw_trk][lb_nw_chunk*32+b] = 1'b1;
          written_now[lb_nw_trk] = 1'b1;
        end
      end
      if (nw_gnt && lb_nw_amo) begin
        model_amo[lb_nw_trk] = {lb_nw_poison, lb_nw_data};
        model_amo_known[lb_nw_trk] = 1'b1;
        written_now[lb_nw_trk] = 1'b1;
      end
      if (rb_gnt) lb_rb_valid = 1'b0;
      @(posedge clk);
    end

    $display(
        "%0d reads, %0d port B grants, %0d reads in the cycle a write of their tracker landed (%0d with an operand)",
        reads, rb_grants, late_reads, late_amo_reads);
    errors += shn_tb_verdict_pkg::assert_failures();
    if (errors == 0 && late_reads > 0 && late_amo_reads > 0 && rb_grants > 0)
      $display("PASS: tb_lbuf");
    else $display("FAIL: tb_lbuf, %0d errors", errors);
    $finish;
  end

endmodule
